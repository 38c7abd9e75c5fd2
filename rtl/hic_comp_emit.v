// ============================================================================
// hic_comp_emit.v : LZ4 sequence encoder and output line packer
// ============================================================================

module hic_comp_emit #(
    parameter integer LINE_DEPTH = 4,
    parameter integer SEQ_W = 85
) (
    input wire clk,
    input wire rst_n,

    // job control
    input  wire        s_abort,
    output wire        m_done,
    output wire        m_incomp,
    output wire [11:0] m_length,

    // the two oldest sequences, oldest in the low half
    input  wire [        1:0] s_seq_valid,
    input  wire [2*SEQ_W-1:0] s_seq_data,
    output wire [        1:0] m_seq_pop,

    // literal history reads, one for each sequence of an item
    output wire         m_literal_read_valid,
    output wire [ 11:0] m_literal_read_addr,
    input  wire [127:0] s_literal_data,
    output wire         m_pair_read_valid,
    output wire [ 11:0] m_pair_read_addr,
    input  wire [127:0] s_pair_data,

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
  localparam [12:0] Chunk = 13'd16;

  localparam [1:0] StateRun = 2'd0;
  localparam [1:0] StateFlush = 2'd1;
  localparam [1:0] StateStop = 2'd2;

  integer lane;
  integer stage_byte;
  integer merge_byte;

  // --------------------------------------------------------------------------
  // Sequence fields
  // --------------------------------------------------------------------------
  // A queue entry holds the sequence and its coded lengths: last, literal
  // start and count, offset, token, header length, closing literal length
  // byte, trailer length, closing match length byte and total length.
  wire [SEQ_W-1:0] first_seq = s_seq_data[SEQ_W-1:0];
  wire [SEQ_W-1:0] second_seq = s_seq_data[2*SEQ_W-1:SEQ_W];

  wire first_last = first_seq[84];
  wire [11:0] first_start = first_seq[83:72];
  wire [12:0] first_literals = first_seq[71:59];
  wire [11:0] first_offset = first_seq[58:47];
  wire [7:0] first_token = first_seq[46:39];
  wire [4:0] first_header = first_seq[38:34];
  wire [7:0] first_literal_tail = first_seq[33:26];
  wire [4:0] first_trailer = first_seq[25:21];
  wire [7:0] first_match_tail = first_seq[20:13];
  wire [12:0] first_total = first_seq[12:0];

  wire second_last = second_seq[84];
  wire [11:0] second_start = second_seq[83:72];
  wire [12:0] second_literals = second_seq[71:59];
  wire [11:0] second_offset = second_seq[58:47];
  wire [7:0] second_token = second_seq[46:39];
  wire [4:0] second_header = second_seq[38:34];
  wire [7:0] second_literal_tail = second_seq[33:26];
  wire [4:0] second_trailer = second_seq[25:21];
  wire [7:0] second_match_tail = second_seq[20:13];
  wire [12:0] second_total = second_seq[12:0];

  // --------------------------------------------------------------------------
  // Request state
  // --------------------------------------------------------------------------
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [12:0] position_reg;
  reg [12:0] position_next;

  reg stage1_valid_reg;
  reg stage2_valid_reg;
  reg stopped_reg;

  wire [SpaceW:0] in_flight = {{SpaceW{1'b0}}, stage1_valid_reg} + {{SpaceW{1'b0}}, stage2_valid_reg};
  wire issue_room = ({1'b0, s_line_space} > in_flight) && !stopped_reg;

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      state_reg    <= StateRun;
      position_reg <= 13'd0;
    end else begin
      state_reg    <= state_next;
      position_reg <= position_next;
    end
  end

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------
  // An item is up to 16 bytes of one sequence, or two whole sequences that
  // fit in 16 bytes together. Its literals come from the two history reads,
  // each placed so that item byte j reads history byte j.
  wire [12:0] first_remain = first_total - position_reg;
  wire pair = (position_reg == 13'd0) && s_seq_valid[1] && !first_last &&
      (first_total + second_total <= Chunk);
  wire first_ends = pair || (first_remain <= Chunk);
  wire item_valid = (state_reg == StateRun) && issue_room && s_seq_valid[0];
  wire [4:0] item_count = pair ? first_total[4:0] + second_total[4:0] :
      (first_ends ? first_remain[4:0] : 5'd16);
  wire item_last = pair ? second_last : (first_ends && first_last);

  // Byte of a sequence at an index from its token, and whether it is a
  // literal to be taken from history
  function automatic [8:0] sequence_byte;
    input [12:0] index;
    input [7:0] token;
    input [4:0] header;
    input [12:0] literals;
    input [7:0] literal_tail;
    input [11:0] offset;
    input [4:0] trailer;
    input [7:0] match_tail;
    reg [12:0] literal_end;
    reg [12:0] trailer_index;
    begin
      literal_end   = {8'd0, header} + literals;
      trailer_index = index - literal_end;
      if (index == 13'd0) begin
        sequence_byte = {1'b0, token};
      end else if (index < {8'd0, header} - 13'd1) begin
        sequence_byte = {1'b0, 8'hFF};
      end else if (index < {8'd0, header}) begin
        sequence_byte = {1'b0, literal_tail};
      end else if (index < literal_end) begin
        sequence_byte = {1'b1, 8'd0};
      end else if (trailer_index == 13'd0) begin
        sequence_byte = {1'b0, offset[7:0]};
      end else if (trailer_index == 13'd1) begin
        sequence_byte = {5'd0, offset[11:8]};
      end else if (trailer_index < {8'd0, trailer} - 13'd1) begin
        sequence_byte = {1'b0, 8'hFF};
      end else begin
        sequence_byte = {1'b0, match_tail};
      end
    end
  endfunction

  reg [127:0] item_bytes;
  reg [ 15:0] first_mask;
  reg [ 15:0] second_mask;
  reg [  8:0] lane_byte;

  // Item bytes are formed only for an item that issues
  always @(*) begin
    item_bytes  = 128'd0;
    first_mask  = 16'd0;
    second_mask = 16'd0;
    lane_byte   = 9'd0;
    for (lane = 0; lane < ChunkBytes; lane = lane + 1) begin
      if (!item_valid) begin
        lane_byte = 9'd0;
      end else if (pair && (lane[12:0] >= first_total)) begin
        lane_byte = sequence_byte(
          lane[12:0] - first_total,
          second_token,
          second_header,
          second_literals,
          second_literal_tail,
          second_offset,
          second_trailer,
          second_match_tail
        );
        second_mask[lane] = lane_byte[8];
      end else begin
        lane_byte = sequence_byte(
          position_reg + lane[12:0],
          first_token,
          first_header,
          first_literals,
          first_literal_tail,
          first_offset,
          first_trailer,
          first_match_tail
        );
        first_mask[lane] = lane_byte[8];
      end
      item_bytes[lane*8+:8] = lane_byte[7:0];
    end
  end

  reg block_done;

  always @(*) begin
    state_next    = state_reg;
    position_next = position_reg;
    block_done    = 1'b0;
    case (state_reg)
      StateRun: begin
        if (item_valid) begin
          position_next = first_ends ? 13'd0 : position_reg + Chunk;
          if (item_last) begin
            state_next = StateFlush;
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
  reg [ 15:0] stage1_first_mask_reg;
  reg [ 15:0] stage1_second_mask_reg;
  reg [  4:0] stage1_count_reg;
  reg [127:0] stage1_bytes_reg;
  reg [  4:0] stage2_count_reg;
  reg [127:0] stage2_bytes_reg;
  reg [127:0] stage1_merged;

  always @(*) begin
    for (stage_byte = 0; stage_byte < ChunkBytes; stage_byte = stage_byte + 1) begin
      if (!stage1_valid_reg) begin
        stage1_merged[stage_byte*8+:8] = 8'd0;
      end else if (stage1_first_mask_reg[stage_byte]) begin
        stage1_merged[stage_byte*8+:8] = s_literal_data[stage_byte*8+:8];
      end else if (stage1_second_mask_reg[stage_byte]) begin
        stage1_merged[stage_byte*8+:8] = s_pair_data[stage_byte*8+:8];
      end else begin
        stage1_merged[stage_byte*8+:8] = stage1_bytes_reg[stage_byte*8+:8];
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
      stage1_first_mask_reg  <= first_mask;
      stage1_second_mask_reg <= second_mask;
      stage1_count_reg       <= item_count;
      stage1_bytes_reg       <= item_bytes;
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
  reg [BufferBytes*8-1:0] shifted;
  reg [BufferBytes*8-1:0] merged;

  always @(*) begin
    merge_byte = 0;
    shifted = {(BufferBytes * 8) {1'b0}};
    merged  = {(BufferBytes * 8) {1'b0}};
    if (append) begin
      shifted = {{(BufferBytes - ChunkBytes) * 8{1'b0}}, stage2_bytes_reg} << {fill_reg, 3'b000};
      for (merge_byte = 0; merge_byte < BufferBytes; merge_byte = merge_byte + 1) begin
        merged[merge_byte*8+:8] = (merge_byte[6:0] < {1'b0, fill_reg}) ?
            buffer_reg[merge_byte*8+:8] : shifted[merge_byte*8+:8];
      end
    end
  end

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

  assign m_seq_pop            = item_valid ? (pair ? 2'd2 : {1'b0, first_ends}) : 2'd0;
  assign m_literal_read_valid = item_valid;
  assign m_literal_read_addr  = first_start - {7'd0, first_header} + position_reg[11:0];
  assign m_pair_read_valid    = item_valid && pair;
  assign m_pair_read_addr     = second_start - {7'd0, second_header} - first_total[11:0];
  assign m_line_valid         = line_full || flush_line;
  assign m_line_index         = index_reg;
  assign m_line_data          = line_full ? merged[LineBytes*8-1:0] : buffer_reg[LineBytes*8-1:0];
  assign m_done               = block_done;
  assign m_incomp             = over_limit;
  assign m_length             = total_reg[11:0];

endmodule
