// ============================================================================
// hic_alloc_engine.v : bitmap line engine of the allocator
// ============================================================================

`include "hic_defs.vh"

module hic_alloc_engine #(
    parameter integer SLOTS     = 8,
    parameter integer LINE_BITS = 512,
    parameter integer MAX_TAKE  = 16
) (
    input wire clk,
    input wire rst_n,

    // geometry
    input wire [`HIC_PAGE_W-1:0] cfg_cbmp_base,
    input wire [`HIC_PAGE_W-1:0] cfg_fbmp_base,
    input wire [   `HIC_IDX_W:0] far_first,

    // pool ranges in pool index space
    input wire [3*`HIC_IDX_W-1:0] range_lo,
    input wire [3*`HIC_IDX_W-1:0] range_hi,
    input wire                    excl_valid,
    input wire [  `HIC_IDX_W-1:0] excl_lo,
    input wire [  `HIC_IDX_W-1:0] excl_hi,

    // bit clears
    input  wire                   fq_valid,
    output reg                    fq_ready,
    input  wire [`HIC_POOL_W-1:0] fq_pool,
    input  wire [ `HIC_IDX_W-1:0] fq_index,

    // refills
    input  wire [                                   2:0] rf_valid,
    output wire [                                   2:0] rf_ready,
    input  wire [3*(`HIC_IDX_W+1-$clog2(LINE_BITS))-1:0] rf_line,
    input  wire [              3*$clog2(MAX_TAKE+1)-1:0] rf_limit,
    output wire                                          push_valid,
    output wire [                       `HIC_POOL_W-1:0] push_pool,
    output wire [                        `HIC_IDX_W-1:0] push_index,
    output wire                                          done_valid,
    output wire [                       `HIC_POOL_W-1:0] done_pool,
    output wire [    `HIC_IDX_W+1-$clog2(LINE_BITS)-1:0] done_line,
    output wire                                          done_more,
    output wire                                          count_valid,
    output wire [                       `HIC_POOL_W-1:0] count_pool,
    output wire [                   $clog2(LINE_BITS):0] count_free,

    // whole-line clears
    input  wire                                      cl_valid,
    output wire                                      cl_ready,
    input  wire                                      cl_frame,
    input  wire [`HIC_IDX_W+1-$clog2(LINE_BITS)-1:0] cl_line,

    // status
    output wire [2:0] refill_busy,
    output wire       free_busy,
    output wire       idle,

    // metadata port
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
  localparam integer LineW = `HIC_LINE_W;
  localparam integer SrcW = `HIC_DSRC_W;
  localparam integer BitsW = $clog2(LINE_BITS);
  localparam integer LineNumW = IdxW + 1 - BitsW;
  localparam integer TakeW = $clog2(MAX_TAKE + 1);
  localparam integer SlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer OffW = BitsW + 1;
  localparam [IdxW+1:0] LineSpan = LINE_BITS[IdxW+1:0];

  localparam [PoolW-1:0] PoolChunk = `HIC_POOL_CHUNK;
  localparam [PoolW-1:0] PoolFrame = `HIC_POOL_FRAME;
  localparam [PoolW-1:0] PoolFar = `HIC_POOL_FAR;

  // slot states
  localparam [2:0] SlotIdle = 3'd0;
  localparam [2:0] SlotReadReq = 3'd1;
  localparam [2:0] SlotReadWait = 3'd2;
  localparam [2:0] SlotExtract = 3'd3;
  localparam [2:0] SlotWriteReq = 3'd4;
  localparam [2:0] SlotWriteWait = 3'd5;

  // slot kinds
  localparam [1:0] KindFree = 2'd0;
  localparam [1:0] KindRefill = 2'd1;
  localparam [1:0] KindClear = 2'd2;

  // extractor states
  localparam [1:0] ExtIdle = 2'd0;
  localparam [1:0] ExtMask = 2'd1;
  localparam [1:0] ExtRun = 2'd2;
  localparam [1:0] ExtDrain = 2'd3;

  // bitmap engine sources are 32 and up
  localparam [SrcW-1:0] SrcBase = {`HIC_MSRC_ALLOC, {(SrcW - 2) {1'b0}}};

  // offset of a range edge inside a line, clamped to 0..LINE_BITS
  function automatic [OffW-1:0] edge_offset(input [IdxW:0] edge_index, input [IdxW:0] base);
    reg [IdxW+1:0] difference;
    begin
      difference = {1'b0, edge_index} - {1'b0, base};
      if (edge_index <= base) begin
        edge_offset = {OffW{1'b0}};
      end else if (difference >= LineSpan) begin
        edge_offset = LINE_BITS[OffW-1:0];
      end else begin
        edge_offset = difference[OffW-1:0];
      end
    end
  endfunction

  wire [       IdxW:0] far_offset = far_first;

  // ----------------------------------------------------------------------------
  // Bit decoders
  // ----------------------------------------------------------------------------
  // Per-bit logic is spelled out in generate loops, so no procedural loop
  // walks the 512 bits of a line.
  wire [    BitsW-1:0] free_position;
  wire [LINE_BITS-1:0] free_onehot;
  wire [LINE_BITS-1:0] take_onehot;
  wire [LINE_BITS-1:0] below_hi;
  wire [LINE_BITS-1:0] below_lo;
  wire [LINE_BITS-1:0] below_excl_hi;
  wire [LINE_BITS-1:0] below_excl_lo;
  wire [LINE_BITS-1:0] free_bits_reversed;
  wire [LINE_BITS-1:0] scan_first;
  wire [LINE_BITS-1:0] scan_first_reversed;
  wire [LINE_BITS-1:0] take_bit;
  wire [    BitsW-1:0] take_code;
  reg  [    BitsW-1:0] take_position_reg;
  reg  [     OffW-1:0] ext_lo_reg;
  reg  [     OffW-1:0] ext_hi_reg;
  reg  [     OffW-1:0] ext_excl_lo_reg;
  reg  [     OffW-1:0] ext_excl_hi_reg;
  reg  [LINE_BITS-1:0] free_bits_reg;

  genvar bit_index;
  genvar code_bit;
  generate
    for (bit_index = 0; bit_index < LINE_BITS; bit_index = bit_index + 1) begin : g_bit
      assign free_onehot[bit_index] = (free_position == bit_index);
      assign take_onehot[bit_index] = (take_position_reg == bit_index);
      assign below_hi[bit_index] = (ext_hi_reg > bit_index);
      assign below_lo[bit_index] = (ext_lo_reg > bit_index);
      assign below_excl_hi[bit_index] = (ext_excl_hi_reg > bit_index);
      assign below_excl_lo[bit_index] = (ext_excl_lo_reg > bit_index);
      assign free_bits_reversed[bit_index] = free_bits_reg[LINE_BITS-1-bit_index];
      assign scan_first_reversed[bit_index] = scan_first[LINE_BITS-1-bit_index];
    end
    for (code_bit = 0; code_bit < BitsW; code_bit = code_bit + 1) begin : g_code
      wire [LINE_BITS-1:0] terms;
      for (bit_index = 0; bit_index < LINE_BITS; bit_index = bit_index + 1) begin : g_term
        if (((bit_index >> code_bit) & 1) != 0) begin : g_one
          assign terms[bit_index] = take_bit[bit_index];
        end else begin : g_zero
          assign terms[bit_index] = 1'b0;
        end
      end
      assign take_code[code_bit] = |terms;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Slot table
  // ----------------------------------------------------------------------------
  reg     [          2:0] slot_state_reg [0:SLOTS-1];
  reg     [          1:0] slot_kind_reg  [0:SLOTS-1];
  reg     [    PoolW-1:0] slot_pool_reg  [0:SLOTS-1];
  reg                     slot_frame_reg [0:SLOTS-1];
  reg     [ LineNumW-1:0] slot_line_reg  [0:SLOTS-1];
  reg     [    TakeW-1:0] slot_limit_reg [0:SLOTS-1];
  reg     [LINE_BITS-1:0] slot_mask_reg  [0:SLOTS-1];
  reg     [LINE_BITS-1:0] slot_data_reg  [0:SLOTS-1];

  reg     [    SLOTS-1:0] slot_idle;
  reg     [    SLOTS-1:0] slot_read_req;
  reg     [    SLOTS-1:0] slot_write_req;
  reg     [    SLOTS-1:0] slot_extract;
  reg     [    SLOTS-1:0] slot_free_kind;
  reg     [          2:0] pool_refill;

  integer                 status_slot;
  integer                 idle_scan;
  integer                 match_slot;
  integer                 read_scan;
  integer                 write_scan;
  integer                 ext_scan;
  always @(*) begin
    pool_refill = 3'b000;
    for (status_slot = 0; status_slot < SLOTS; status_slot = status_slot + 1) begin
      slot_idle[status_slot] = (slot_state_reg[status_slot] == SlotIdle);
      slot_read_req[status_slot] = (slot_state_reg[status_slot] == SlotReadReq);
      slot_write_req[status_slot] = (slot_state_reg[status_slot] == SlotWriteReq);
      slot_extract[status_slot] = (slot_state_reg[status_slot] == SlotExtract);
      slot_free_kind[status_slot] = !slot_idle[status_slot] && (slot_kind_reg[status_slot] != KindRefill);
      if (!slot_idle[status_slot] && slot_kind_reg[status_slot] == KindRefill) begin
        pool_refill[slot_pool_reg[status_slot]] = 1'b1;
      end
    end
  end

  assign refill_busy = pool_refill;
  assign free_busy   = |slot_free_kind;
  assign idle        = &slot_idle;

  // lowest idle slot
  wire [SLOTS-1:0] idle_prefix;

  hic_prefix_or #(
      .N(SLOTS)
  ) u_idle_prefix (
      .in (slot_idle),
      .out(idle_prefix)
  );

  wire [SLOTS-1:0] idle_first = idle_prefix & ~(idle_prefix << 1);
  reg  [SlotW-1:0] idle_slot;

  always @(*) begin
    idle_slot = {SlotW{1'b0}};
    for (idle_scan = 0; idle_scan < SLOTS; idle_scan = idle_scan + 1) begin
      if (idle_first[idle_scan]) begin
        idle_slot = idle_scan[SlotW-1:0];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Responses
  // ----------------------------------------------------------------------------
  wire             read_back = mrr_valid && (mrr_src[SrcW-1-:2] == `HIC_MSRC_ALLOC) &&
      ({{(32 - SrcW + 2) {1'b0}}, mrr_src[SrcW-3:0]} < $unsigned(
      SLOTS
  ));
  wire [SlotW-1:0] read_slot = mrr_src[SlotW-1:0];
  wire read_error = mrr_resp[1];
  wire             write_back = mbr_valid && (mbr_src[SrcW-1-:2] == `HIC_MSRC_ALLOC) &&
      ({{(32 - SrcW + 2) {1'b0}}, mbr_src[SrcW-3:0]} < $unsigned(
      SLOTS
  ));
  wire [SlotW-1:0] write_slot = mbr_src[SlotW-1:0];
  wire write_error = mbr_resp[1];

  // ----------------------------------------------------------------------------
  // New operations
  // ----------------------------------------------------------------------------
  // Each new operation is compared with every busy slot, so only one
  // operation per bitmap line is in flight. A clear of a line whose read is
  // still outstanding joins that slot's mask instead of waiting.
  wire free_frame = (fq_pool != PoolChunk);
  wire [IdxW:0] free_bit = (fq_pool == PoolFar) ? far_offset + {1'b0, fq_index} : {1'b0, fq_index};
  wire [LineNumW-1:0] free_line = free_bit[IdxW:BitsW];
  assign free_position = free_bit[BitsW-1:0];

  wire [2:0] refill_grant;
  reg [PoolW-1:0] refill_pool;
  reg [LineNumW-1:0] refill_line;
  reg [TakeW-1:0] refill_limit;

  hic_rr_arb #(
      .N(3)
  ) u_refill_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rf_valid),
      .advance(|rf_ready),
      .grant  (refill_grant)
  );

  integer pool;
  always @(*) begin
    refill_pool  = PoolChunk;
    refill_line  = {LineNumW{1'b0}};
    refill_limit = {TakeW{1'b0}};
    for (pool = 0; pool < 3; pool = pool + 1) begin
      if (refill_grant[pool]) begin
        refill_pool  = pool[PoolW-1:0];
        refill_line  = rf_line[pool*LineNumW+:LineNumW];
        refill_limit = rf_limit[pool*TakeW+:TakeW];
      end
    end
  end

  wire refill_frame = (refill_pool != PoolChunk);

  reg [SLOTS-1:0] free_match;
  reg [SLOTS-1:0] free_join;
  reg [SLOTS-1:0] refill_match;
  reg [SLOTS-1:0] clear_match;

  always @(*) begin
    for (match_slot = 0; match_slot < SLOTS; match_slot = match_slot + 1) begin
      free_match[match_slot] = !slot_idle[match_slot] && (slot_frame_reg[match_slot] == free_frame) &&
          (slot_line_reg[match_slot] == free_line);
      free_join[match_slot] = free_match[match_slot] && (slot_kind_reg[match_slot] == KindFree) &&
          (slot_read_req[match_slot] || (slot_state_reg[match_slot] == SlotReadWait &&
          !(read_back && read_slot == match_slot[SlotW-1:0])));
      refill_match[match_slot] = !slot_idle[match_slot] && (slot_frame_reg[match_slot] == refill_frame) &&
          (slot_line_reg[match_slot] == refill_line);
      clear_match[match_slot] = !slot_idle[match_slot] && (slot_frame_reg[match_slot] == cl_frame) &&
          (slot_line_reg[match_slot] == cl_line);
    end
  end

  // Clears win, then bit clears and refills take turns.
  reg  turn_reg;
  wire any_idle = |slot_idle;
  wire clear_go = cl_valid && any_idle && !(|clear_match);
  wire free_join_go = fq_valid && (|free_join) && !clear_go;
  wire free_new_ok = fq_valid && !(|free_match) && any_idle;
  wire refill_ok = (|rf_valid) && !(|refill_match) && any_idle;
  wire free_new_go = free_new_ok && !clear_go && !free_join_go && (!refill_ok || !turn_reg);
  wire refill_go = refill_ok && !clear_go && !free_join_go && !free_new_go;

  assign cl_ready = clear_go;
  assign rf_ready = {3{refill_go}} & refill_grant;

  always @(*) begin
    fq_ready = free_join_go || free_new_go;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if (free_new_go || refill_go) begin
      turn_reg <= refill_go ? 1'b0 : 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Read requests
  // ----------------------------------------------------------------------------
  reg              mr_valid_reg;
  reg  [SlotW-1:0] mr_slot_reg;
  wire [SLOTS-1:0] read_grant;
  wire             read_load = !mr_valid_reg || mr_ready;
  wire             read_issue = read_load && (|slot_read_req);
  reg  [SlotW-1:0] read_pick;

  hic_rr_arb #(
      .N(SLOTS)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slot_read_req),
      .advance(read_issue),
      .grant  (read_grant)
  );

  always @(*) begin
    read_pick = {SlotW{1'b0}};
    for (read_scan = 0; read_scan < SLOTS; read_scan = read_scan + 1) begin
      if (read_grant[read_scan]) begin
        read_pick = read_scan[SlotW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mr_valid_reg <= 1'b0;
    end else if (read_load) begin
      mr_valid_reg <= read_issue;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      mr_slot_reg <= read_pick;
    end
  end

  function automatic [LineW-1:0] line_address(input frame, input [LineNumW-1:0] line);
    begin
      line_address = {frame ? cfg_fbmp_base : cfg_cbmp_base, 6'b0} +
          {{(LineW - LineNumW) {1'b0}}, line};
    end
  endfunction

  assign mr_valid = mr_valid_reg;
  assign mr_addr  = line_address(slot_frame_reg[mr_slot_reg], slot_line_reg[mr_slot_reg]);
  assign mr_src   = SrcBase | {{(SrcW - SlotW) {1'b0}}, mr_slot_reg};

  // ----------------------------------------------------------------------------
  // Write requests
  // ----------------------------------------------------------------------------
  reg              mw_valid_reg;
  reg  [SlotW-1:0] mw_slot_reg;
  wire [SLOTS-1:0] write_grant;
  wire             write_load = !mw_valid_reg || mw_ready;
  wire             write_issue = write_load && (|slot_write_req);
  reg  [SlotW-1:0] write_pick;

  hic_rr_arb #(
      .N(SLOTS)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slot_write_req),
      .advance(write_issue),
      .grant  (write_grant)
  );

  always @(*) begin
    write_pick = {SlotW{1'b0}};
    for (write_scan = 0; write_scan < SLOTS; write_scan = write_scan + 1) begin
      if (write_grant[write_scan]) begin
        write_pick = write_scan[SlotW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mw_valid_reg <= 1'b0;
    end else if (write_load) begin
      mw_valid_reg <= write_issue;
    end
  end

  always @(posedge clk) begin
    if (write_issue) begin
      mw_slot_reg <= write_pick;
    end
  end

  assign mw_valid = mw_valid_reg;
  assign mw_addr  = line_address(slot_frame_reg[mw_slot_reg], slot_line_reg[mw_slot_reg]);
  assign mw_src   = SrcBase | {{(SrcW - SlotW) {1'b0}}, mw_slot_reg};
  assign mw_strb  = {`HIC_STRB_W{1'b1}};

  generate
    if (LINE_BITS < `HIC_DATA_W) begin : g_pad
      assign mw_data = {{(`HIC_DATA_W - LINE_BITS) {1'b0}}, slot_data_reg[mw_slot_reg]};
    end else begin : g_full
      assign mw_data = slot_data_reg[mw_slot_reg];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Extractor
  // ----------------------------------------------------------------------------
  // Free bits are taken one a cycle with a log-depth priority encoder, the
  // lowest first for chunks and far frames and the highest first for frames.
  reg  [         1:0] ext_state_reg;
  reg  [   SlotW-1:0] ext_slot_reg;
  reg  [   PoolW-1:0] ext_pool_reg;
  reg  [LineNumW-1:0] ext_line_reg;
  reg  [    IdxW-1:0] ext_base_reg;
  reg  [   TakeW-1:0] ext_left_reg;
  reg  [   TakeW-1:0] ext_pushed_reg;
  reg                 ext_more_reg;
  reg                 ext_excl_reg;
  reg                 take_valid_reg;

  wire [   SLOTS-1:0] ext_grant;
  wire                ext_start = (ext_state_reg == ExtIdle) && (|slot_extract);
  reg  [   SlotW-1:0] ext_pick;

  hic_rr_arb #(
      .N(SLOTS)
  ) u_ext_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slot_extract),
      .advance(ext_start),
      .grant  (ext_grant)
  );

  always @(*) begin
    ext_pick = {SlotW{1'b0}};
    for (ext_scan = 0; ext_scan < SLOTS; ext_scan = ext_scan + 1) begin
      if (ext_grant[ext_scan]) begin
        ext_pick = ext_scan[SlotW-1:0];
      end
    end
  end

  // range edges of the picked line
  wire [PoolW-1:0] pick_pool = slot_pool_reg[ext_pick];
  wire [IdxW:0] pick_bit_base = {slot_line_reg[ext_pick], {BitsW{1'b0}}};
  wire [IdxW:0] pick_base = (pick_pool == PoolFar) ? pick_bit_base - far_offset : pick_bit_base;
  wire [IdxW-1:0] pick_lo = range_lo[pick_pool*IdxW+:IdxW];
  wire [IdxW-1:0] pick_hi = range_hi[pick_pool*IdxW+:IdxW];

  // take one bit
  wire highest_first = (ext_pool_reg == PoolFrame);
  wire [LINE_BITS-1:0] scan_bits = highest_first ? free_bits_reversed : free_bits_reg;
  wire [LINE_BITS-1:0] scan_prefix;

  hic_prefix_or #(
      .N(LINE_BITS)
  ) u_scan_prefix (
      .in (scan_bits),
      .out(scan_prefix)
  );

  assign scan_first = scan_prefix & ~(scan_prefix << 1);
  assign take_bit   = highest_first ? scan_first_reversed : scan_first;
  wire any_free = |free_bits_reg;
  wire take_now = (ext_state_reg == ExtRun) && any_free && (ext_left_reg != 0);

  // check the taken index against the pool as it stands now
  wire [IdxW-1:0] take_index = ext_base_reg + {{(IdxW - BitsW) {1'b0}}, take_position_reg};
  wire [IdxW-1:0] take_lo = range_lo[ext_pool_reg*IdxW+:IdxW];
  wire [IdxW-1:0] take_hi = range_hi[ext_pool_reg*IdxW+:IdxW];
  wire take_excluded = (ext_pool_reg == PoolChunk) && excl_valid && (take_index >= excl_lo) &&
      (take_index < excl_hi);
  wire take_ok = take_valid_reg && (take_index >= take_lo) && (take_index < take_hi) &&
      !take_excluded;

  assign push_valid = take_ok;
  assign push_pool  = ext_pool_reg;
  assign push_index = take_index;

  wire ext_finish = (ext_state_reg == ExtDrain) && !take_valid_reg;

  assign done_valid = ext_finish;
  assign done_pool  = ext_pool_reg;
  assign done_line  = ext_line_reg;
  assign done_more  = ext_more_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ext_state_reg  <= ExtIdle;
      take_valid_reg <= 1'b0;
    end else begin
      take_valid_reg <= take_now;
      case (ext_state_reg)
        ExtIdle: begin
          if (ext_start) begin
            ext_state_reg <= ExtMask;
          end
        end
        ExtMask: begin
          ext_state_reg <= ExtRun;
        end
        ExtRun: begin
          if (!take_now) begin
            ext_state_reg <= ExtDrain;
          end
        end
        default: begin
          if (!take_valid_reg) begin
            ext_state_reg <= ExtIdle;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ext_start) begin
      ext_slot_reg    <= ext_pick;
      ext_pool_reg    <= pick_pool;
      ext_line_reg    <= slot_line_reg[ext_pick];
      ext_base_reg    <= pick_base[IdxW-1:0];
      ext_lo_reg      <= edge_offset({1'b0, pick_lo}, pick_base);
      ext_hi_reg      <= edge_offset({1'b0, pick_hi}, pick_base);
      ext_excl_reg    <= (pick_pool == PoolChunk) && excl_valid;
      ext_excl_lo_reg <= edge_offset({1'b0, excl_lo}, pick_base);
      ext_excl_hi_reg <= edge_offset({1'b0, excl_hi}, pick_base);
      ext_left_reg    <= slot_limit_reg[ext_pick];
      ext_pushed_reg  <= {TakeW{1'b0}};
    end
    if (ext_state_reg == ExtMask) begin
      free_bits_reg <= ~slot_data_reg[ext_slot_reg] & below_hi & ~below_lo &
          ~({LINE_BITS{ext_excl_reg}} & below_excl_hi & ~below_excl_lo);
    end
    if (take_now) begin
      free_bits_reg     <= free_bits_reg & ~take_bit;
      ext_left_reg      <= ext_left_reg - 1'b1;
      take_position_reg <= take_code;
    end
    if (ext_state_reg == ExtRun && !take_now) begin
      ext_more_reg <= any_free;
    end
    if (take_ok) begin
      ext_pushed_reg <= ext_pushed_reg + 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Free bit count
  // ----------------------------------------------------------------------------
  // A refill that may take no index is a count read. The masked free bits of
  // its line are counted in three register stages (bytes, groups of eight
  // bytes, the line), sampled in the first cycle after the mask is loaded.
  localparam integer Bytes = LINE_BITS / 8;
  localparam integer Groups = (Bytes + 7) / 8;

  reg                 ext_fresh_reg;
  reg                 byte_valid_reg;
  reg                 group_valid_reg;
  reg                 line_valid_reg;
  reg     [PoolW-1:0] byte_pool_reg;
  reg     [PoolW-1:0] group_pool_reg;
  reg     [PoolW-1:0] line_pool_reg;
  reg     [      3:0] byte_count_reg  [ 0:Bytes-1];
  reg     [      6:0] group_count_reg [0:Groups-1];
  reg     [ OffW-1:0] line_count_reg;
  reg     [ OffW-1:0] line_sum;
  wire    [ OffW-1:0] group_term      [0:Groups-1];
  wire    [      6:0] group_sum       [0:Groups-1];
  integer             sum_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      ext_fresh_reg   <= 1'b0;
      byte_valid_reg  <= 1'b0;
      group_valid_reg <= 1'b0;
      line_valid_reg  <= 1'b0;
    end else begin
      ext_fresh_reg   <= (ext_state_reg == ExtMask) && (ext_left_reg == 0);
      byte_valid_reg  <= ext_fresh_reg;
      group_valid_reg <= byte_valid_reg;
      line_valid_reg  <= group_valid_reg;
    end
  end

  genvar byte_index;
  genvar group_index;
  generate
    for (byte_index = 0; byte_index < Bytes; byte_index = byte_index + 1) begin : g_byte_count
      wire [7:0] bits = free_bits_reg[byte_index*8+:8];
      always @(posedge clk) begin
        byte_count_reg[byte_index] <= {3'b000, bits[0]} + {3'b000, bits[1]} +
            {3'b000, bits[2]} + {3'b000, bits[3]} + {3'b000, bits[4]} + {3'b000, bits[5]} +
            {3'b000, bits[6]} + {3'b000, bits[7]};
      end
    end
    for (group_index = 0; group_index < Groups; group_index = group_index + 1) begin : g_group_count
      wire [6:0] terms[0:7];
      for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_term
        if (group_index * 8 + byte_index < Bytes) begin : g_byte
          assign terms[byte_index] = {3'b000, byte_count_reg[group_index*8+byte_index]};
        end else begin : g_pad
          assign terms[byte_index] = 7'd0;
        end
      end
      assign group_sum[group_index] = terms[0] + terms[1] + terms[2] + terms[3] + terms[4] +
          terms[5] + terms[6] + terms[7];
      always @(posedge clk) begin
        group_count_reg[group_index] <= group_sum[group_index];
      end
      if (OffW > 7) begin : g_wide
        assign group_term[group_index] = {{(OffW - 7) {1'b0}}, group_count_reg[group_index]};
      end else begin : g_narrow
        assign group_term[group_index] = group_count_reg[group_index][OffW-1:0];
      end
    end
  endgenerate

  always @(*) begin
    line_sum = {OffW{1'b0}};
    for (sum_group = 0; sum_group < Groups; sum_group = sum_group + 1) begin
      line_sum = line_sum + group_term[sum_group];
    end
  end

  always @(posedge clk) begin
    byte_pool_reg  <= ext_pool_reg;
    group_pool_reg <= byte_pool_reg;
    line_pool_reg  <= group_pool_reg;
    line_count_reg <= line_sum;
  end

  assign count_valid = line_valid_reg;
  assign count_pool  = line_pool_reg;
  assign count_free  = line_count_reg;

  // ----------------------------------------------------------------------------
  // Slot updates
  // ----------------------------------------------------------------------------
  wire [SlotW-1:0] new_slot = idle_slot;
  integer state_slot;
  integer data_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (state_slot = 0; state_slot < SLOTS; state_slot = state_slot + 1) begin
        slot_state_reg[state_slot] <= SlotIdle;
      end
    end else begin
      for (state_slot = 0; state_slot < SLOTS; state_slot = state_slot + 1) begin
        if (read_issue && read_pick == state_slot[SlotW-1:0]) begin
          slot_state_reg[state_slot] <= SlotReadWait;
        end
        if (write_issue && write_pick == state_slot[SlotW-1:0]) begin
          slot_state_reg[state_slot] <= SlotWriteWait;
        end
        if (read_back && read_slot == state_slot[SlotW-1:0] && slot_state_reg[state_slot] == SlotReadWait)
        begin
          if (read_error) begin
            slot_state_reg[state_slot] <= SlotReadReq;
          end else if (slot_kind_reg[state_slot] == KindRefill) begin
            slot_state_reg[state_slot] <= SlotExtract;
          end else begin
            slot_state_reg[state_slot] <= SlotWriteReq;
          end
        end
        if (write_back && write_slot == state_slot[SlotW-1:0] && slot_state_reg[state_slot] == SlotWriteWait)
        begin
          slot_state_reg[state_slot] <= write_error ? SlotWriteReq : SlotIdle;
        end
        if (ext_finish && ext_slot_reg == state_slot[SlotW-1:0]) begin
          slot_state_reg[state_slot] <= (ext_pushed_reg != 0) ? SlotWriteReq : SlotIdle;
        end
        if ((clear_go || free_new_go || refill_go) && new_slot == state_slot[SlotW-1:0]) begin
          slot_state_reg[state_slot] <= clear_go ? SlotWriteReq : SlotReadReq;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (data_slot = 0; data_slot < SLOTS; data_slot = data_slot + 1) begin
      if (new_slot == data_slot[SlotW-1:0]) begin
        if (clear_go) begin
          slot_kind_reg[data_slot]  <= KindClear;
          slot_pool_reg[data_slot]  <= cl_frame ? PoolFrame : PoolChunk;
          slot_frame_reg[data_slot] <= cl_frame;
          slot_line_reg[data_slot]  <= cl_line;
          slot_data_reg[data_slot]  <= {LINE_BITS{1'b0}};
        end else if (free_new_go) begin
          slot_kind_reg[data_slot]  <= KindFree;
          slot_pool_reg[data_slot]  <= fq_pool;
          slot_frame_reg[data_slot] <= free_frame;
          slot_line_reg[data_slot]  <= free_line;
          slot_mask_reg[data_slot]  <= free_onehot;
        end else if (refill_go) begin
          slot_kind_reg[data_slot]  <= KindRefill;
          slot_pool_reg[data_slot]  <= refill_pool;
          slot_frame_reg[data_slot] <= refill_frame;
          slot_line_reg[data_slot]  <= refill_line;
          slot_limit_reg[data_slot] <= refill_limit;
        end
      end
      if (free_join_go && free_join[data_slot]) begin
        slot_mask_reg[data_slot] <= slot_mask_reg[data_slot] | free_onehot;
      end
      if (read_back && read_slot == data_slot[SlotW-1:0] && slot_state_reg[data_slot] == SlotReadWait &&
          !read_error) begin
        if (slot_kind_reg[data_slot] == KindRefill) begin
          slot_data_reg[data_slot] <= mrr_data[LINE_BITS-1:0];
        end else begin
          slot_data_reg[data_slot] <= mrr_data[LINE_BITS-1:0] & ~slot_mask_reg[data_slot];
        end
      end
      if (take_ok && ext_slot_reg == data_slot[SlotW-1:0]) begin
        slot_data_reg[data_slot] <= slot_data_reg[data_slot] | take_onehot;
      end
    end
  end

endmodule
