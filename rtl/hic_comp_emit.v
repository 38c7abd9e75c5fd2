// ============================================================================
// hic_comp_emit.v : LZ4 sequence encoder and output line packer
// ============================================================================

module hic_comp_emit #(
    parameter integer LINE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // job control
    input  wire        s_abort,
    output wire        m_done,
    output wire        m_incomp,
    output wire [11:0] m_length,

    // sequences
    input  wire        s_seq_valid,
    output wire        m_seq_pop,
    input  wire        s_seq_last,
    input  wire [11:0] s_seq_literal_start,
    input  wire [12:0] s_seq_literal_count,
    input  wire [11:0] s_seq_offset,
    input  wire [11:0] s_seq_match_length,

    // literal history reads
    output wire         m_literal_read_valid,
    output wire [ 11:0] m_literal_read_addr,
    input  wire [127:0] s_literal_data,

    // output lines
    input  wire [$clog2(LINE_DEPTH+1)-1:0] s_line_space,
    output wire                            m_line_valid,
    output wire [                     5:0] m_line_index,
    output wire [                   511:0] m_line_data
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer ChunkBytes = 16;
  localparam integer LineBytes = 64;
  localparam integer BufferBytes = LineBytes + ChunkBytes - 1;
  localparam integer SpaceW = $clog2(LINE_DEPTH + 1);
  localparam [12:0] BlockMax = 13'd3584;

  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateHead = 3'd1;
  localparam [2:0] StateLiteral = 3'd2;
  localparam [2:0] StateTail = 3'd3;
  localparam [2:0] StateFlush = 3'd4;
  localparam [2:0] StateStop = 3'd5;

  integer field_byte;
  integer short_byte;
  integer stage_byte;
  integer step;

  // --------------------------------------------------------------------------
  // Request state
  // --------------------------------------------------------------------------
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg last_reg;
  reg last_next;
  reg [11:0] literal_addr_reg;
  reg [11:0] literal_addr_next;
  reg [12:0] literal_left_reg;
  reg [12:0] literal_left_next;
  reg [3:0] match_code_reg;
  reg [3:0] match_code_next;
  reg [11:0] offset_reg;
  reg [11:0] offset_next;
  reg [11:0] match_length_reg;
  reg [11:0] match_length_next;
  reg prefix_reg;
  reg prefix_next;
  reg extend_reg;
  reg extend_next;
  reg [11:0] remain_reg;
  reg [11:0] remain_next;

  reg stage1_valid_reg;
  reg stage2_valid_reg;
  reg stopped_reg;

  wire [SpaceW:0] in_flight = {{SpaceW{1'b0}}, stage1_valid_reg} + {{SpaceW{1'b0}}, stage2_valid_reg};
  wire issue_room = ({1'b0, s_line_space} > in_flight) && !stopped_reg;

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      state_reg <= StateIdle;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    last_reg         <= last_next;
    literal_addr_reg <= literal_addr_next;
    literal_left_reg <= literal_left_next;
    match_code_reg   <= match_code_next;
    offset_reg       <= offset_next;
    match_length_reg <= match_length_next;
    prefix_reg       <= prefix_next;
    extend_reg       <= extend_next;
    remain_reg       <= remain_next;
  end

  // --------------------------------------------------------------------------
  // Length field bytes
  // --------------------------------------------------------------------------
  // A field is its prefix (token or offset) and then the length extension,
  // runs of 255 closed by one smaller byte, up to 16 bytes a cycle. The
  // count of whole 255 steps is found with constant compares.
  reg  [  1:0] prefix_count;
  reg  [ 15:0] prefix_bytes;
  reg  [  4:0] field_avail;
  reg  [  4:0] field_steps;
  reg  [ 11:0] field_avail_sum;
  reg          field_full;
  reg  [  4:0] field_count;
  reg          field_done;
  reg  [ 11:0] field_remain;
  reg  [  7:0] field_tail;
  reg  [127:0] field_bytes;

  wire         head_state = (state_reg == StateHead);
  wire [  3:0] literal_code = (literal_left_reg >= 13'd15) ? 4'd15 : literal_left_reg[3:0];

  always @(*) begin
    prefix_count = prefix_reg ? (head_state ? 2'd1 : 2'd2) : 2'd0;
    prefix_bytes = head_state ? {8'd0, literal_code, match_code_reg} : {4'd0, offset_reg};
    field_avail = 5'd16 - {3'd0, prefix_count};
    field_avail_sum = {field_avail[3:0], 8'd0} - {7'd0, field_avail};
    field_full = extend_reg && (remain_reg >= field_avail_sum);
    field_steps = 5'd0;
    for (step = 1; step < ChunkBytes; step = step + 1) begin
      if (remain_reg >= step[11:0] * 12'd255) begin
        field_steps = step[4:0];
      end
    end
    // 255 k is -k modulo 256
    field_tail = remain_reg[7:0] + {3'd0, field_steps};
    if (!extend_reg) begin
      field_count  = {3'd0, prefix_count};
      field_done   = 1'b1;
      field_remain = remain_reg;
    end else if (field_full) begin
      field_count  = 5'd16;
      field_done   = 1'b0;
      field_remain = remain_reg - field_avail_sum;
      field_steps  = field_avail;
    end else begin
      field_count  = {3'd0, prefix_count} + field_steps + 5'd1;
      field_done   = 1'b1;
      field_remain = remain_reg;
    end
    for (field_byte = 0; field_byte < ChunkBytes; field_byte = field_byte + 1) begin
      if (field_byte[4:0] < {3'd0, prefix_count}) begin
        field_bytes[field_byte*8+:8] = prefix_bytes[field_byte*8+:8];
      end else if (field_byte[4:0] < {3'd0, prefix_count} + field_steps) begin
        field_bytes[field_byte*8+:8] = 8'hFF;
      end else begin
        field_bytes[field_byte*8+:8] = field_tail;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence steps
  // --------------------------------------------------------------------------
  reg item_valid;
  reg item_literal;
  reg item_short;
  reg [4:0] item_count;
  reg seq_pop;
  reg block_done;

  wire [12:0] literal_chunk = (literal_left_reg > 13'd16) ? 13'd16 : literal_left_reg;
  wire [11:0] tail_extra = match_length_reg - 12'd19;

  // A sequence with few literals and a short match goes out as one item:
  // token, literals and offset.
  wire short_seq = prefix_reg && (last_reg ? (literal_left_reg <= 13'd14) :
      ((literal_left_reg <= 13'd13) && (match_length_reg < 12'd19)));
  wire [4:0] short_count = 5'd1 + literal_left_reg[4:0] + (last_reg ? 5'd0 : 5'd2);
  reg [127:0] short_bytes;
  reg [15:0] short_mask;

  always @(*) begin
    for (short_byte = 0; short_byte < ChunkBytes; short_byte = short_byte + 1) begin
      short_mask[short_byte] = (short_byte[4:0] != 5'd0) &&
          (short_byte[4:0] <= literal_left_reg[4:0]);
      if (short_byte == 0) begin
        short_bytes[short_byte*8+:8] = {literal_code, match_code_reg};
      end else if (short_byte[4:0] == literal_left_reg[4:0] + 5'd1) begin
        short_bytes[short_byte*8+:8] = offset_reg[7:0];
      end else begin
        short_bytes[short_byte*8+:8] = {4'd0, offset_reg[11:8]};
      end
    end
  end

  always @(*) begin
    state_next        = state_reg;
    last_next         = last_reg;
    literal_addr_next = literal_addr_reg;
    literal_left_next = literal_left_reg;
    match_code_next   = match_code_reg;
    offset_next       = offset_reg;
    match_length_next = match_length_reg;
    prefix_next       = prefix_reg;
    extend_next       = extend_reg;
    remain_next       = remain_reg;
    item_valid        = 1'b0;
    item_literal      = 1'b0;
    item_short        = 1'b0;
    item_count        = field_count;
    seq_pop           = 1'b0;
    block_done        = 1'b0;

    // next sequence, taken when the previous one ends
    if (((state_reg == StateIdle) ||
         ((state_reg == StateHead) && issue_room && short_seq && !last_reg) ||
         ((state_reg == StateTail) && issue_room && field_done)) && s_seq_valid) begin
      seq_pop = 1'b1;
      last_next = s_seq_last;
      literal_addr_next = s_seq_literal_start;
      literal_left_next = s_seq_literal_count;
      match_code_next   = s_seq_last ? 4'd0 :
          ((s_seq_match_length >= 12'd19) ? 4'd15 : s_seq_match_length[3:0] - 4'd4);
      offset_next = s_seq_offset;
      match_length_next = s_seq_match_length;
      prefix_next = 1'b1;
      extend_next = (s_seq_literal_count >= 13'd15);
      remain_next = s_seq_literal_count[11:0] - 12'd15;
    end

    case (state_reg)
      StateIdle: begin
        if (s_seq_valid) begin
          state_next = StateHead;
        end
      end
      StateHead: begin
        if (issue_room && short_seq) begin
          item_valid = 1'b1;
          item_short = 1'b1;
          item_count = short_count;
          if (last_reg) begin
            state_next = StateFlush;
          end else if (!s_seq_valid) begin
            state_next = StateIdle;
          end
        end else if (issue_room) begin
          item_valid  = 1'b1;
          prefix_next = 1'b0;
          remain_next = field_remain;
          if (field_done) begin
            if (literal_left_reg != 13'd0) begin
              state_next = StateLiteral;
            end else begin
              state_next  = StateTail;
              prefix_next = 1'b1;
              extend_next = (match_length_reg >= 12'd19);
              remain_next = tail_extra;
            end
          end
        end
      end
      StateLiteral: begin
        if (issue_room) begin
          item_valid        = 1'b1;
          item_literal      = 1'b1;
          item_count        = literal_chunk[4:0];
          literal_addr_next = literal_addr_reg + 12'd16;
          literal_left_next = literal_left_reg - literal_chunk;
          if (literal_left_reg <= 13'd16) begin
            if (last_reg) begin
              state_next = StateFlush;
            end else begin
              state_next  = StateTail;
              prefix_next = 1'b1;
              extend_next = (match_length_reg >= 12'd19);
              remain_next = tail_extra;
            end
          end
        end
      end
      StateTail: begin
        if (issue_room) begin
          item_valid  = 1'b1;
          prefix_next = 1'b0;
          remain_next = field_remain;
          if (field_done) begin
            state_next = s_seq_valid ? StateHead : StateIdle;
            if (s_seq_valid) begin
              prefix_next = 1'b1;
              remain_next = s_seq_literal_count[11:0] - 12'd15;
            end
          end
        end
      end
      StateFlush: begin
        if (!stage1_valid_reg && !stage2_valid_reg && !stopped_reg &&
            (s_line_space != {SpaceW{1'b0}})) begin
          block_done = 1'b1;
          state_next = StateStop;
        end
      end
      default: begin
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Byte stage
  // --------------------------------------------------------------------------
  reg          stage1_shift_reg;
  reg  [ 15:0] stage1_mask_reg;
  reg  [  4:0] stage1_count_reg;
  reg  [127:0] stage1_bytes_reg;
  reg  [  4:0] stage2_count_reg;
  reg  [127:0] stage2_bytes_reg;

  // literals under the item's mask, one byte later for a short sequence
  wire [135:0] literal_window = {s_literal_data, 8'd0};
  reg  [127:0] stage1_merged;

  always @(*) begin
    for (stage_byte = 0; stage_byte < ChunkBytes; stage_byte = stage_byte + 1) begin
      if (!stage1_mask_reg[stage_byte]) begin
        stage1_merged[stage_byte*8+:8] = stage1_bytes_reg[stage_byte*8+:8];
      end else if (stage1_shift_reg) begin
        stage1_merged[stage_byte*8+:8] = literal_window[stage_byte*8+:8];
      end else begin
        stage1_merged[stage_byte*8+:8] = s_literal_data[stage_byte*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= item_valid;
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (item_valid) begin
      stage1_shift_reg <= item_short;
      stage1_mask_reg  <= item_short ? short_mask : {16{item_literal}};
      stage1_count_reg <= item_count;
      stage1_bytes_reg <= item_short ? short_bytes : field_bytes;
    end
    if (stage1_valid_reg) begin
      stage2_count_reg <= stage1_count_reg;
      stage2_bytes_reg <= stage1_merged;
    end
  end

  // --------------------------------------------------------------------------
  // Line packer
  // --------------------------------------------------------------------------
  reg [BufferBytes*8-1:0] buffer_reg;
  reg [5:0] fill_reg;
  reg [5:0] index_reg;
  reg [12:0] total_reg;

  wire [12:0] total_sum = total_reg + {8'd0, stage2_count_reg};
  wire over_limit = stage2_valid_reg && !stopped_reg && (total_sum > BlockMax);
  wire [4:0] append_count = over_limit ? BlockMax[4:0] - total_reg[4:0] : stage2_count_reg;
  wire append = stage2_valid_reg && !stopped_reg;
  wire [6:0] fill_sum = {1'b0, fill_reg} + {2'd0, append_count};
  wire line_full = append && fill_sum[6];
  wire [BufferBytes*8-1:0] shifted = {{(BufferBytes - ChunkBytes) * 8{1'b0}}, stage2_bytes_reg} <<
      {fill_reg, 3'b000};
  wire [BufferBytes*8-1:0] held_bytes = ~({BufferBytes * 8{1'b1}} << {fill_reg, 3'b000});
  wire [BufferBytes*8-1:0] merged = (buffer_reg & held_bytes) | (shifted & ~held_bytes);

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      fill_reg    <= 6'd0;
      index_reg   <= 6'd0;
      total_reg   <= 13'd0;
      stopped_reg <= 1'b0;
    end else if (append) begin
      fill_reg  <= fill_sum[5:0];
      total_reg <= total_reg + {8'd0, append_count};
      if (line_full) begin
        index_reg <= index_reg + 6'd1;
      end
      if (over_limit) begin
        stopped_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (append) begin
      if (line_full) begin
        buffer_reg <= merged >> (LineBytes * 8);
      end else begin
        buffer_reg <= merged;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire flush_line = block_done && (fill_reg != 6'd0);

  assign m_seq_pop            = seq_pop;
  assign m_literal_read_valid = item_valid && (item_literal || item_short);
  assign m_literal_read_addr  = literal_addr_reg;
  assign m_line_valid         = line_full || flush_line;
  assign m_line_index         = index_reg;
  assign m_line_data          = line_full ? merged[LineBytes*8-1:0] : buffer_reg[LineBytes*8-1:0];
  assign m_done               = block_done;
  assign m_incomp             = over_limit;
  assign m_length             = total_reg[11:0];

endmodule
