// ============================================================================
// hic_comp_parse.v : compressor greedy parse and match extension
// ============================================================================

module hic_comp_parse (
    input wire clk,
    input wire rst_n,

    // job control
    input wire s_abort,
    input wire s_start,
    input wire s_slot,

    // candidate rows from the hash pass
    input wire         s_cand_write_valid,
    input wire         s_cand_write_slot,
    input wire [  8:0] s_cand_write_row,
    input wire [127:0] s_cand_write_data,

    // match source and current history reads
    output wire         m_source_read_valid,
    output wire [ 11:0] m_source_read_addr,
    input  wire [127:0] s_source_data,
    output wire         m_current_read_valid,
    output wire [ 11:0] m_current_read_addr,
    input  wire [127:0] s_current_data,

    // up to two sequences a cycle, first in the low half
    output wire [ 1:0] m_seq_count,
    input  wire        s_seq_ready,
    output wire [ 1:0] m_seq_last,
    output wire [23:0] m_seq_literal_start,
    output wire [25:0] m_seq_literal_count,
    output wire [23:0] m_seq_offset,
    output wire [23:0] m_seq_match_length
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Lanes = 8;
  localparam integer WindowRows = 4;
  localparam integer WindowLanes = Lanes * WindowRows;
  localparam integer PosW = 12;
  localparam integer CursorW = 13;
  localparam integer CodeW = 3;
  localparam integer CandW = 1 + CodeW + PosW;
  localparam integer RowDataW = CandW * Lanes;
  localparam integer ChunkBytes = 16;
  localparam integer OffsetW = 6;
  localparam [CursorW-1:0] LastStart = 13'd4084;
  localparam [PosW-1:0] MatchLimit = 12'd4091;
  localparam [CodeW-1:0] CodeLong = 3'd4;
  localparam [CursorW-1:0] PageBytes = 13'd4096;
  localparam [OffsetW-1:0] NoLane = 6'd32;

  localparam [1:0] StateIdle = 2'd0;
  localparam [1:0] StateChain = 2'd1;
  localparam [1:0] StateExtend = 2'd2;
  localparam [1:0] StateLast = 2'd3;

  integer                window_lane;
  integer                first_lane;
  integer                second_lane;
  integer                byte_index;
  integer                bank_index;

  // --------------------------------------------------------------------------
  // Candidate window
  // --------------------------------------------------------------------------
  // Rows sit in four banks by row mod 4, so the four rows from any base row
  // are read in one cycle. Each bank holds two pages, and the hash pass
  // fills one while the other is parsed.
  reg                    window_read;
  reg     [         8:0] window_base;
  reg     [         8:0] base_reg;
  reg     [         6:0] bank_addr   [0:WindowRows-1];
  wire    [RowDataW-1:0] bank_data   [0:WindowRows-1];

  always @(*) begin
    for (bank_index = 0; bank_index < WindowRows; bank_index = bank_index + 1) begin
      bank_addr[bank_index] = window_base[8:2] + {6'd0, (bank_index[1:0] < window_base[1:0])};
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < WindowRows; bank = bank + 1) begin : g_bank
      hic_ram_1r1w #(
          .WIDTH(RowDataW),
          .DEPTH(256)
      ) u_rows (
          .clk  (clk),
          .wen  (s_cand_write_valid && (s_cand_write_row[1:0] == bank)),
          .waddr({s_cand_write_slot, s_cand_write_row[8:2]}),
          .wdata(s_cand_write_data),
          .ren  (window_read),
          .raddr({s_slot, bank_addr[bank]}),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (window_read) begin
      base_reg <= window_base;
    end
  end

  reg [WindowLanes-1:0] lane_valid;
  reg [       PosW-1:0] lane_source[0:WindowLanes-1];
  reg [      CodeW-1:0] lane_code  [0:WindowLanes-1];
  reg [   RowDataW-1:0] row_data;

  always @(*) begin
    for (window_lane = 0; window_lane < WindowLanes; window_lane = window_lane + 1) begin
      row_data = bank_data[(base_reg[1:0]+window_lane[4:3])];
      lane_valid[window_lane] = row_data[window_lane[2:0]*CandW+CandW-1] &&
          ({base_reg, 3'd0} + {8'd0, window_lane[4:0]} <= LastStart);
      lane_code[window_lane] = row_data[window_lane[2:0]*CandW+PosW+:CodeW];
      lane_source[window_lane] = row_data[window_lane[2:0]*CandW+:PosW];
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [        1:0] state_reg;
  reg [        1:0] state_next;
  reg [CursorW-1:0] cursor_reg;
  reg [CursorW-1:0] cursor_next;
  reg [CursorW-1:0] anchor_reg;
  reg [CursorW-1:0] anchor_next;
  reg [   PosW-1:0] match_pos_reg;
  reg [   PosW-1:0] match_pos_next;
  reg [   PosW-1:0] offset_reg;
  reg [   PosW-1:0] offset_next;
  reg [   PosW-1:0] source_reg;
  reg [   PosW-1:0] source_next;
  reg [   PosW-1:0] current_reg;
  reg [   PosW-1:0] current_next;

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      state_reg <= StateIdle;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    cursor_reg    <= cursor_next;
    anchor_reg    <= anchor_next;
    match_pos_reg <= match_pos_next;
    offset_reg    <= offset_next;
    source_reg    <= source_next;
    current_reg   <= current_next;
  end

  // --------------------------------------------------------------------------
  // Extension compare
  // --------------------------------------------------------------------------
  // Both windows are read from the page already in history, so an
  // overlapping match compares original bytes like any other.
  reg [ChunkBytes-1:0] byte_equal;
  reg [           4:0] equal_run;
  reg                  run_open;

  always @(*) begin
    equal_run = 5'd0;
    run_open  = 1'b1;
    for (byte_index = 0; byte_index < ChunkBytes; byte_index = byte_index + 1) begin
      byte_equal[byte_index] = (s_source_data[byte_index*8+:8] == s_current_data[byte_index*8+:8]) &&
          ({1'b0, current_reg} + byte_index[12:0] < {1'b0, MatchLimit});
      if (run_open && byte_equal[byte_index]) begin
        equal_run = equal_run + 5'd1;
      end else begin
        run_open = 1'b0;
      end
    end
  end

  wire [PosW-1:0] match_end = current_reg + {7'd0, equal_run};
  wire chunk_full = equal_run[4];
  wire extend_end = (state_reg == StateExtend) && !chunk_full;

  // --------------------------------------------------------------------------
  // Candidate chain
  // --------------------------------------------------------------------------
  // The chain starts at the cursor, or at the end of a long match that ends
  // in this cycle. Its first link takes the first candidate from there, and
  // a second link follows a short first one, so two sequences of a few bytes
  // each are chosen in one cycle.
  wire [CursorW-1:0] window_end = {1'b0, base_reg, 3'd0} + 13'd32;
  wire [OffsetW-1:0] chain_start = extend_end ? match_end[OffsetW-1:0] : cursor_reg[OffsetW-1:0];
  wire [OffsetW-1:0] first_offset = chain_start - {base_reg[2:0], 3'd0};
  reg [OffsetW-1:0] first_pick;

  always @(*) begin
    first_pick = NoLane;
    for (first_lane = WindowLanes - 1; first_lane >= 0; first_lane = first_lane - 1) begin
      if (lane_valid[first_lane] && ({1'b0, first_lane[4:0]} >= first_offset)) begin
        first_pick = first_lane[OffsetW-1:0];
      end
    end
  end

  wire               first_found = !first_pick[5];
  wire [   PosW-1:0] first_pos = {base_reg, 3'd0} + {7'd0, first_pick[4:0]};
  wire [   PosW-1:0] first_source = lane_source[first_pick[4:0]];
  wire [  CodeW-1:0] first_code = lane_code[first_pick[4:0]];
  wire               first_long = (first_code == CodeLong);
  wire [   PosW-1:0] first_current = first_pos + 12'd8;
  wire [   PosW-1:0] first_length = {10'd0, first_code[1:0]} + 12'd4;
  wire [CursorW-1:0] first_end = {1'b0, first_pos} + {1'b0, first_length};

  // second link, only after a short first link that is not itself second
  wire [OffsetW-1:0] second_offset = {1'b0, first_pick[4:0]} + {3'd0, first_code[1:0]} + 6'd4;
  reg  [OffsetW-1:0] second_pick;

  always @(*) begin
    second_pick = NoLane;
    for (second_lane = WindowLanes - 1; second_lane >= 0; second_lane = second_lane - 1) begin
      if (lane_valid[second_lane] && ({1'b0, second_lane[4:0]} >= second_offset)) begin
        second_pick = second_lane[OffsetW-1:0];
      end
    end
  end

  wire               second_found = !second_pick[5];
  wire [   PosW-1:0] second_pos = {base_reg, 3'd0} + {7'd0, second_pick[4:0]};
  wire [   PosW-1:0] second_source = lane_source[second_pick[4:0]];
  wire [  CodeW-1:0] second_code = lane_code[second_pick[4:0]];
  wire               second_long = (second_code == CodeLong);
  wire [   PosW-1:0] second_current = second_pos + 12'd8;
  wire [   PosW-1:0] second_length = {10'd0, second_code[1:0]} + 12'd4;
  wire [CursorW-1:0] second_end = {1'b0, second_pos} + {1'b0, second_length};

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  reg  [        1:0] seq_count;
  reg                seq_last;
  reg  [       11:0] seq0_literal_start;
  reg  [       12:0] seq0_literal_count;
  reg  [       11:0] seq0_offset;
  reg  [       11:0] seq0_match_length;
  reg  [       11:0] seq1_literal_start;
  reg  [       12:0] seq1_literal_count;
  reg  [       11:0] seq1_offset;
  reg  [       11:0] seq1_match_length;
  reg                history_read;
  reg  [       11:0] source_addr;
  reg  [       11:0] current_addr;
  reg                long_start;
  reg  [       11:0] long_pos;
  reg  [       11:0] long_source;
  reg  [       11:0] long_current;

  // The cursor after a chain that found no further candidate is the window
  // end, or the end of the last match when that lies past it
  always @(*) begin
    state_next         = state_reg;
    cursor_next        = cursor_reg;
    anchor_next        = anchor_reg;
    match_pos_next     = match_pos_reg;
    offset_next        = offset_reg;
    source_next        = source_reg;
    current_next       = current_reg;
    window_read        = 1'b0;
    window_base        = cursor_reg[11:3];
    history_read       = 1'b0;
    source_addr        = source_reg;
    current_addr       = current_reg;
    seq_count          = 2'd0;
    seq_last           = 1'b0;
    seq0_literal_start = anchor_reg[11:0];
    seq0_literal_count = {1'b0, match_pos_reg} - anchor_reg;
    seq0_offset        = offset_reg;
    seq0_match_length  = match_end - match_pos_reg;
    seq1_literal_start = first_end[11:0];
    seq1_literal_count = {1'b0, second_pos} - first_end;
    seq1_offset        = second_current - second_source;
    seq1_match_length  = second_length;
    long_start         = 1'b0;
    long_pos           = first_pos;
    long_source        = first_source;
    long_current       = first_current;

    case (state_reg)
      StateIdle: begin
        if (s_start) begin
          cursor_next = {CursorW{1'b0}};
          anchor_next = {CursorW{1'b0}};
          window_read = 1'b1;
          window_base = 9'd0;
          state_next  = StateChain;
        end
      end
      StateChain: begin
        if (!s_seq_ready) begin
          // the queue has no room, so the same window is read again
          window_read = 1'b1;
          window_base = base_reg;
        end else if (!first_found) begin
          cursor_next = window_end;
        end else if (first_long) begin
          long_start = 1'b1;
        end else begin
          seq_count          = 2'd1;
          seq0_literal_start = anchor_reg[11:0];
          seq0_literal_count = {1'b0, first_pos} - anchor_reg;
          seq0_offset        = first_current - first_source;
          seq0_match_length  = first_length;
          anchor_next        = first_end;
          if (!second_found) begin
            cursor_next = (first_end > window_end) ? first_end : window_end;
          end else if (second_long) begin
            long_start   = 1'b1;
            long_pos     = second_pos;
            long_source  = second_source;
            long_current = second_current;
          end else begin
            seq_count   = 2'd2;
            anchor_next = second_end;
            cursor_next = second_end;
          end
        end
      end
      StateExtend: begin
        if (chunk_full) begin
          source_next  = source_reg + 12'd16;
          current_next = current_reg + 12'd16;
          history_read = 1'b1;
          source_addr  = source_reg + 12'd16;
          current_addr = current_reg + 12'd16;
          window_read  = 1'b1;
          window_base  = current_addr[PosW-1:3];
        end else if (!s_seq_ready) begin
          // the queue has no room, so the same chunk and window are read again
          history_read = 1'b1;
          window_read  = 1'b1;
          window_base  = base_reg;
        end else begin
          seq_count   = 2'd1;
          anchor_next = {1'b0, match_end};
          cursor_next = window_end;
          if (first_found && first_long) begin
            long_start = 1'b1;
          end else if (first_found) begin
            seq_count          = 2'd2;
            seq1_literal_start = match_end;
            seq1_literal_count = {1'b0, first_pos} - {1'b0, match_end};
            seq1_offset        = first_current - first_source;
            seq1_match_length  = first_length;
            anchor_next        = first_end;
            cursor_next        = first_end;
          end
          state_next = StateChain;
        end
      end
      default: begin
        if (s_seq_ready) begin
          seq_count          = 2'd1;
          seq_last           = 1'b1;
          seq0_literal_count = PageBytes - anchor_reg;
          state_next         = StateIdle;
        end
      end
    endcase

    // a long match reads its first 16 bytes past the verified eight
    if (long_start) begin
      match_pos_next = long_pos;
      offset_next    = long_current - long_source;
      source_next    = long_source;
      current_next   = long_current;
      history_read   = 1'b1;
      source_addr    = long_source;
      current_addr   = long_current;
      state_next     = StateExtend;
    end

    // the next window, and the last sequence once no candidate is left
    if (s_seq_ready && ((state_reg == StateChain) || ((state_reg == StateExtend) && !chunk_full))) begin
      if (long_start) begin
        window_read = 1'b1;
        window_base = long_current[PosW-1:3];
      end else if (cursor_next > LastStart) begin
        state_next = StateLast;
      end else begin
        window_read = 1'b1;
        window_base = cursor_next[11:3];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_source_read_valid = history_read;
  assign m_source_read_addr = source_addr;
  assign m_current_read_valid = history_read;
  assign m_current_read_addr = current_addr;

  assign m_seq_count = seq_count;
  assign m_seq_last = {1'b0, seq_last};
  assign m_seq_literal_start = {seq1_literal_start, seq0_literal_start};
  assign m_seq_literal_count = {seq1_literal_count, seq0_literal_count};
  assign m_seq_offset = {seq1_offset, seq0_offset};
  assign m_seq_match_length = {seq1_match_length, seq0_match_length};

endmodule
