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
  localparam integer LaneW = 5;
  localparam integer RelW = 6;
  localparam integer PosW = 12;
  localparam integer CursorW = 13;
  localparam integer RowW = 9;
  localparam integer BankRowW = 7;
  localparam integer CodeW = 3;
  localparam integer CandW = 1 + CodeW + PosW;
  localparam integer RowDataW = CandW * Lanes;
  localparam integer ChunkBytes = 16;
  localparam integer RunW = 5;
  localparam integer Advances = 5;
  localparam integer ChainStarts = 8;
  localparam integer PaddedLanes = WindowLanes + 8;

  // A link is a lane with a candidate: its lane, whether it is long, and the
  // end of its match relative to the window (up to 38 for a short match).
  // A pair is a first link and the link that follows it.
  localparam integer LinkW = LaneW + 1 + RelW;
  localparam integer PairW = 2 * LinkW + 1;

  localparam [CursorW-1:0] LastStart = 13'd4084;
  localparam [PosW-1:0] MatchLimit = 12'd4091;
  localparam [CodeW-1:0] CodeLong = 3'd4;
  localparam [CursorW-1:0] PageBytes = 13'd4096;
  localparam [RelW-1:0] WindowEnd = 6'd32;
  localparam [RowW:0] LastRow = 10'd511;
  localparam [RowW:0] EdgeRow = 10'd510;
  localparam [2:0] EdgeOffset = 3'd5;

  localparam [1:0] StateIdle = 2'd0;
  localparam [1:0] StateChain = 2'd1;
  localparam [1:0] StateExtend = 2'd2;
  localparam [1:0] StateLast = 2'd3;

  integer                window_lane;
  integer                pair_lane;
  integer                step;
  integer                bank_index;
  integer                address_bank;
  integer                advance_index;
  integer                byte_index;

  // --------------------------------------------------------------------------
  // Candidate window
  // --------------------------------------------------------------------------
  // Rows sit in four banks by row mod 4, so the four rows from any base row
  // are read in one cycle. Each bank holds two pages, and the hash pass
  // fills one while the other is parsed.
  reg                    window_read;
  reg                    window_late;
  reg     [    RowW-1:0] window_early_base;
  reg     [         2:0] window_advance;
  reg     [    RowW-1:0] window_base;
  reg     [    RowW-1:0] base_reg;
  reg     [BankRowW-1:0] bank_addr         [0:WindowRows-1];
  reg     [BankRowW-1:0] early_bank_addr   [0:WindowRows-1];
  wire    [RowDataW-1:0] bank_data         [0:WindowRows-1];

  // Row sums and bank addresses of every advance are formed from base_reg
  // alone, so the late advance only selects among them
  reg     [      RowW:0] row_sum           [  0:Advances-1];
  reg     [BankRowW-1:0] advance_bank_addr [  0:Advances-1] [0:WindowRows-1];
  reg     [Advances-1:0] row_over;
  reg     [Advances-1:0] row_edge;

  always @(*) begin
    for (advance_index = 0; advance_index < Advances; advance_index = advance_index + 1) begin
      row_sum[advance_index]  = {1'b0, base_reg} + advance_index[RowW:0];
      row_over[advance_index] = (row_sum[advance_index] >= LastRow);
      row_edge[advance_index] = (row_sum[advance_index] == EdgeRow);
      for (bank_index = 0; bank_index < WindowRows; bank_index = bank_index + 1) begin
        advance_bank_addr[advance_index][bank_index] = row_sum[advance_index][RowW-1:2] +
            {{(BankRowW - 1) {1'b0}}, (bank_index[1:0] < row_sum[advance_index][1:0])};
      end
    end
  end

  always @(*) begin
    window_base = window_late ? row_sum[window_advance][RowW-1:0] : window_early_base;
    for (address_bank = 0; address_bank < WindowRows; address_bank = address_bank + 1) begin
      early_bank_addr[address_bank] = window_early_base[RowW-1:2] +
          {{(BankRowW - 1) {1'b0}}, (address_bank[1:0] < window_early_base[1:0])};
      bank_addr[address_bank] = window_late ? advance_bank_addr[window_advance][address_bank] :
          early_bank_addr[address_bank];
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

  // --------------------------------------------------------------------------
  // Window lanes
  // --------------------------------------------------------------------------
  reg [WindowLanes-1:0] lane_valid;
  reg [WindowLanes-1:0] lane_long;
  reg [1:0] lane_code[0:WindowLanes-1];
  reg [PosW-1:0] lane_source[0:WindowLanes-1];
  reg [RelW-1:0] lane_end[0:WindowLanes-1];
  reg [WindowLanes*LinkW-1:0] lane_link;
  reg [RowDataW-1:0] row_data;
  reg [CandW-1:0] cand;

  // The window is decoded only in the states that read it
  reg [1:0] state_reg;
  reg [1:0] state_next;
  wire window_active = (state_reg == StateChain) || (state_reg == StateExtend);

  always @(*) begin
    row_data  = {RowDataW{1'b0}};
    cand      = {CandW{1'b0}};
    lane_link = {(WindowLanes * LinkW) {1'b0}};
    for (window_lane = 0; window_lane < WindowLanes; window_lane = window_lane + 1) begin
      lane_valid[window_lane]  = 1'b0;
      lane_long[window_lane]   = 1'b0;
      lane_code[window_lane]   = 2'd0;
      lane_source[window_lane] = {PosW{1'b0}};
      lane_end[window_lane]    = {RelW{1'b0}};
    end

    if (window_active) begin
      for (window_lane = 0; window_lane < WindowLanes; window_lane = window_lane + 1) begin
        row_data = bank_data[(base_reg[1:0]+window_lane[4:3])];
        cand = row_data[window_lane[2:0]*CandW+:CandW];
        lane_valid[window_lane] = cand[CandW-1] &&
          ({1'b0, base_reg, 3'd0} + window_lane[CursorW-1:0] <= LastStart);
        lane_long[window_lane] = (cand[PosW+:CodeW] == CodeLong);
        lane_code[window_lane] = cand[PosW+:2];
        lane_source[window_lane] = cand[PosW-1:0];
        lane_end[window_lane] = window_lane[RelW-1:0] + 6'd4 + {4'd0, lane_code[window_lane]};
        lane_link[window_lane*LinkW+:LinkW] = {
          window_lane[LaneW-1:0], lane_long[window_lane], lane_end[window_lane]
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Links
  // --------------------------------------------------------------------------
  // The first link from every lane of the window, and for every lane the
  // link that follows a short match there. Both depend on the window alone,
  // so the cursor only selects among them at the end of the cycle.
  wire [      WindowLanes-1:0] next_found;
  wire [WindowLanes*LinkW-1:0] next_link;

  hic_comp_scan #(
      .LANES (WindowLanes),
      .WIDTH (LinkW),
      .STARTS(WindowLanes)
  ) u_next_scan (
      .s_valid(lane_valid),
      .s_data (lane_link),
      .m_found(next_found),
      .m_data (next_link)
  );

  wire [PaddedLanes-1:0] padded_found = {{(PaddedLanes - WindowLanes) {1'b0}}, next_found};
  wire [PaddedLanes*LinkW-1:0] padded_link = {
    {((PaddedLanes - WindowLanes) * LinkW) {1'b0}}, next_link
  };
  reg [WindowLanes*PairW-1:0] lane_pair;
  reg follow_found;
  reg [LinkW-1:0] follow_link;

  always @(*) begin
    step = 0;
    lane_pair    = {(WindowLanes * PairW) {1'b0}};
    follow_found = 1'b0;
    follow_link  = {LinkW{1'b0}};
    for (pair_lane = 0; pair_lane < WindowLanes; pair_lane = pair_lane + 1) begin
      if (window_active) begin
        follow_found = 1'b0;
        follow_link  = {LinkW{1'b0}};
        for (step = 0; step < 4; step = step + 1) begin
          if (lane_code[pair_lane] == step[1:0]) begin
            follow_found = padded_found[pair_lane+4+step];
            follow_link  = padded_link[(pair_lane+4+step)*LinkW+:LinkW];
          end
        end
        lane_pair[pair_lane*PairW+:PairW] = {
          lane_link[pair_lane*LinkW+:LinkW], follow_found, follow_link
        };
      end
    end
  end

  wire [      ChainStarts-1:0] pair_found;
  wire [ChainStarts*PairW-1:0] pair_data;

  hic_comp_scan #(
      .LANES (WindowLanes),
      .WIDTH (PairW),
      .STARTS(ChainStarts)
  ) u_pair_scan (
      .s_valid(lane_valid),
      .s_data (lane_pair),
      .m_found(pair_found),
      .m_data (pair_data)
  );

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [     2:0] cursor_offset_reg;
  reg [     2:0] cursor_offset_next;
  reg [PosW-1:0] match_pos_reg;
  reg [PosW-1:0] match_pos_next;
  reg [PosW-1:0] source_reg;
  reg [PosW-1:0] source_next;
  reg [PosW-1:0] current_reg;
  reg [PosW-1:0] current_next;

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      state_reg <= StateIdle;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    cursor_offset_reg    <= cursor_offset_next;
    match_pos_reg <= match_pos_next;
    source_reg    <= source_next;
    current_reg   <= current_next;
  end

  // --------------------------------------------------------------------------
  // Extension compare
  // --------------------------------------------------------------------------
  // Both windows are read from the page already in history, so an
  // overlapping match compares original bytes like any other.
  reg [ChunkBytes-1:0] byte_equal;

  always @(*) begin
    byte_index = 0;
    byte_equal = {ChunkBytes{1'b0}};
    if (state_reg == StateExtend) begin
      for (byte_index = 0; byte_index < ChunkBytes; byte_index = byte_index + 1) begin
        byte_equal[byte_index] = (s_source_data[byte_index*8+:8] == s_current_data[byte_index*8+:8]) &&
          ({1'b0, current_reg} + byte_index[CursorW-1:0] < {1'b0, MatchLimit});
      end
    end
  end

  wire       run_stopped;
  wire [3:0] run_index;

  hic_prio_enc #(
      .N(ChunkBytes),
      .W(4)
  ) u_run (
      .in   (~byte_equal),
      .found(run_stopped),
      .index(run_index)
  );

  wire             chunk_full = !run_stopped;
  wire [ RunW-1:0] equal_run = {chunk_full, run_index};
  wire [ PosW-1:0] match_end = current_reg + {{(PosW - RunW) {1'b0}}, equal_run};
  wire [ RunW-1:0] end_start = {2'd0, current_reg[2:0]} + equal_run;

  // first link after a long match that ends in this cycle
  wire             end_found = next_found[end_start];
  wire [LinkW-1:0] end_link = next_link[end_start*LinkW+:LinkW];

  // first and second links from the cursor
  wire             chain_found = pair_found[cursor_offset_reg];
  wire [PairW-1:0] chain_pair = pair_data[cursor_offset_reg*PairW+:PairW];
  wire [LinkW-1:0] chain_first = chain_pair[PairW-1-:LinkW];
  wire             chain_second_found = chain_pair[LinkW];
  wire [LinkW-1:0] chain_second = chain_pair[LinkW-1:0];

  // --------------------------------------------------------------------------
  // Link positions
  // --------------------------------------------------------------------------
  // The sequence in the low half is the first chain link or the long match
  // that ends, and the one in the high half is the second chain link or the
  // link after the long match.
  wire             end_state = (state_reg == StateExtend);
  wire [LaneW-1:0] low_lane = chain_first[LinkW-1-:LaneW];
  wire [ RelW-1:0] low_end = chain_first[RelW-1:0];
  wire [LaneW-1:0] high_lane = end_state ? end_link[LinkW-1-:LaneW] : chain_second[LinkW-1-:LaneW];
  wire [ RelW-1:0] high_end = end_state ? end_link[RelW-1:0] : chain_second[RelW-1:0];

  wire [ PosW-1:0] low_pos = {row_sum[{1'b0, low_lane[4:3]}][RowW-1:0], low_lane[2:0]};
  wire [ PosW-1:0] low_current = {row_sum[{1'b0, low_lane[4:3]}+3'd1][RowW-1:0], low_lane[2:0]};
  wire [ PosW-1:0] low_stop = {row_sum[low_end[5:3]][RowW-1:0], low_end[2:0]};
  wire [ PosW-1:0] low_source = lane_source[low_lane];
  wire [ PosW-1:0] high_pos = {row_sum[{1'b0, high_lane[4:3]}][RowW-1:0], high_lane[2:0]};
  wire [ PosW-1:0] high_current = {row_sum[{1'b0, high_lane[4:3]}+3'd1][RowW-1:0], high_lane[2:0]};
  wire [ PosW-1:0] high_stop = {row_sum[high_end[5:3]][RowW-1:0], high_end[2:0]};
  wire [ PosW-1:0] high_source = lane_source[high_lane];

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  reg  [      1:0] decide_count;
  reg              decide_last;
  reg              decide_long;
  reg              history_read;
  reg  [ PosW-1:0] source_addr;
  reg  [ PosW-1:0] current_addr;
  reg              long_start;
  reg              long_low;
  reg              move;
  reg  [ RelW-1:0] move_rel;

  always @(*) begin
    state_next         = state_reg;
    cursor_offset_next = cursor_offset_reg;
    match_pos_next     = match_pos_reg;
    source_next        = source_reg;
    current_next       = current_reg;
    window_read        = 1'b0;
    window_late        = 1'b0;
    window_early_base  = base_reg;
    window_advance     = 3'd0;
    history_read       = 1'b0;
    source_addr        = source_reg;
    current_addr       = current_reg;
    decide_count       = 2'd0;
    decide_last        = 1'b0;
    decide_long        = 1'b0;
    long_start         = 1'b0;
    long_low           = 1'b0;
    move               = 1'b0;
    move_rel           = WindowEnd;

    case (state_reg)
      StateIdle: begin
        if (s_start) begin
          cursor_offset_next = 3'd0;
          window_read        = 1'b1;
          window_early_base  = {RowW{1'b0}};
          state_next         = StateChain;
        end
      end
      StateChain: begin
        if (!s_seq_ready) begin
          // the queue has no room, so the same window is read again
          window_read = 1'b1;
        end else if (!chain_found) begin
          move = 1'b1;
        end else if (chain_first[RelW]) begin
          long_start = 1'b1;
          long_low   = 1'b1;
        end else begin
          decide_count = 2'd1;
          if (!chain_second_found) begin
            move     = 1'b1;
            move_rel = (chain_first[RelW-1:0] > WindowEnd) ? chain_first[RelW-1:0] : WindowEnd;
          end else if (chain_second[RelW]) begin
            long_start = 1'b1;
          end else begin
            decide_count = 2'd2;
            move         = 1'b1;
            move_rel     = chain_second[RelW-1:0];
          end
        end
      end
      StateExtend: begin
        if (chunk_full) begin
          source_next       = source_reg + 12'd16;
          current_next      = current_reg + 12'd16;
          history_read      = 1'b1;
          source_addr       = source_reg + 12'd16;
          current_addr      = current_reg + 12'd16;
          window_read       = 1'b1;
          window_early_base = current_addr[PosW-1:3];
        end else if (!s_seq_ready) begin
          // the queue has no room, so the same chunk and window are read again
          history_read = 1'b1;
          window_read  = 1'b1;
        end else begin
          decide_count = 2'd1;
          decide_long  = 1'b1;
          if (!end_found) begin
            move = 1'b1;
          end else if (end_link[RelW]) begin
            long_start = 1'b1;
          end else begin
            decide_count = 2'd2;
            move         = 1'b1;
            move_rel     = end_link[RelW-1:0];
          end
        end
      end
      default: begin
        if (s_seq_ready) begin
          decide_count = 2'd1;
          decide_last  = 1'b1;
          state_next   = StateIdle;
        end
      end
    endcase

    // a long match reads its first 16 bytes past the verified eight
    if (long_start) begin
      match_pos_next = long_low ? low_pos : high_pos;
      source_next    = long_low ? low_source : high_source;
      current_next   = long_low ? low_current : high_current;
      history_read   = 1'b1;
      source_addr    = source_next;
      current_addr   = current_next;
      window_read    = 1'b1;
      window_late    = 1'b1;
      window_advance = {1'b0, (long_low ? low_lane[4:3] : high_lane[4:3])} + 3'd1;
      state_next     = StateExtend;
    end

    // the next window, or the last sequence once the cursor passes the end
    if (move) begin
      cursor_offset_next    = move_rel[2:0];
      window_advance = move_rel[5:3];
      if (row_over[move_rel[5:3]] || (row_edge[move_rel[5:3]] && (move_rel[2:0] >= EdgeOffset))) begin
        state_next = StateLast;
      end else begin
        window_read = 1'b1;
        window_late = 1'b1;
        state_next  = StateChain;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decided sequences
  // --------------------------------------------------------------------------
  // The chosen links are registered, and their literal counts, offsets and
  // lengths are formed from the registers in the next cycle, so no subtract
  // follows the window scans. The engine leaves room in its queues for the
  // sequences held here.
  reg [        1:0] decided_count_reg;
  reg               decided_last_reg;
  reg [   PosW-1:0] decided_pos_reg    [0:1];
  reg [   PosW-1:0] decided_stop_reg   [0:1];
  reg [   PosW-1:0] decided_current_reg[0:1];
  reg [   PosW-1:0] decided_source_reg [0:1];
  reg [CursorW-1:0] anchor_reg;

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      decided_count_reg <= 2'd0;
      decided_last_reg  <= 1'b0;
    end else begin
      decided_count_reg <= decide_count;
      decided_last_reg  <= decide_last;
    end
  end

  always @(posedge clk) begin
    if (decide_count != 2'd0) begin
      decided_pos_reg[0]     <= decide_long ? match_pos_reg : low_pos;
      decided_stop_reg[0]    <= decide_long ? match_end : low_stop;
      decided_current_reg[0] <= decide_long ? current_reg : low_current;
      decided_source_reg[0]  <= decide_long ? source_reg : low_source;
    end
    if (decide_count == 2'd2) begin
      decided_pos_reg[1]     <= high_pos;
      decided_stop_reg[1]    <= high_stop;
      decided_current_reg[1] <= high_current;
      decided_source_reg[1]  <= high_source;
    end
  end

  // the literals of each sequence start where the match before it stopped
  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      anchor_reg <= {CursorW{1'b0}};
    end else if (decided_count_reg == 2'd2) begin
      anchor_reg <= {1'b0, decided_stop_reg[1]};
    end else if (decided_count_reg == 2'd1) begin
      anchor_reg <= {1'b0, decided_stop_reg[0]};
    end
  end

  wire [  CursorW-1:0] seq0_literal_count = decided_last_reg ? PageBytes - anchor_reg :
      {1'b0, decided_pos_reg[0]} - anchor_reg;
  wire [PosW-1:0] seq0_offset = decided_current_reg[0] - decided_source_reg[0];
  wire [PosW-1:0] seq0_match_length = decided_stop_reg[0] - decided_pos_reg[0];
  wire [CursorW-1:0] seq1_literal_count = {1'b0, decided_pos_reg[1]} - {1'b0, decided_stop_reg[0]};
  wire [PosW-1:0] seq1_offset = decided_current_reg[1] - decided_source_reg[1];
  wire [PosW-1:0] seq1_match_length = decided_stop_reg[1] - decided_pos_reg[1];

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_source_read_valid = history_read;
  assign m_source_read_addr = source_addr;
  assign m_current_read_valid = history_read;
  assign m_current_read_addr = current_addr;

  assign m_seq_count = decided_count_reg;
  assign m_seq_last = {1'b0, decided_last_reg};
  assign m_seq_literal_start = {decided_stop_reg[0], anchor_reg[PosW-1:0]};
  assign m_seq_literal_count = {seq1_literal_count, seq0_literal_count};
  assign m_seq_offset = {seq1_offset, seq0_offset};
  assign m_seq_match_length = {seq1_match_length, seq0_match_length};

endmodule
