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
    input wire [103:0] s_cand_write_data,

    // match source and current history reads
    output wire         m_source_read_valid,
    output wire [ 11:0] m_source_read_addr,
    input  wire [127:0] s_source_data,
    output wire         m_current_read_valid,
    output wire [ 11:0] m_current_read_addr,
    input  wire [127:0] s_current_data,

    // sequences
    output wire        m_seq_valid,
    input  wire        s_seq_ready,
    output wire        m_seq_last,
    output wire [11:0] m_seq_literal_start,
    output wire [12:0] m_seq_literal_count,
    output wire [11:0] m_seq_offset,
    output wire [11:0] m_seq_match_length
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Lanes = 8;
  localparam integer WindowRows = 4;
  localparam integer WindowLanes = Lanes * WindowRows;
  localparam integer PosW = 12;
  localparam integer CandW = PosW + 1;
  localparam integer RowDataW = CandW * Lanes;
  localparam integer ChunkBytes = 16;
  localparam [12:0] LastStart = 13'd4084;
  localparam [PosW-1:0] MatchLimit = 12'd4091;
  localparam [8:0] LastRow = 9'd510;
  localparam [12:0] PageBytes = 13'd4096;

  localparam [1:0] StateIdle = 2'd0;
  localparam [1:0] StateScan = 2'd1;
  localparam [1:0] StateExtend = 2'd2;
  localparam [1:0] StateLast = 2'd3;

  integer                window_lane;
  integer                select_lane;
  integer                byte_index;
  integer                bank_index;

  // --------------------------------------------------------------------------
  // Candidate window
  // --------------------------------------------------------------------------
  // Rows sit in four banks by row mod 4, so the four rows from any base row
  // are read in one cycle. A match of up to 19 bytes ends inside the window
  // read with it, and the next match is chosen in the same cycle. Each bank
  // holds two pages, and the hash pass fills one while the other is parsed.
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
  reg [   RowDataW-1:0] row_data;

  always @(*) begin
    for (window_lane = 0; window_lane < WindowLanes; window_lane = window_lane + 1) begin
      row_data = bank_data[(base_reg[1:0]+window_lane[4:3])];
      lane_valid[window_lane] = row_data[window_lane[2:0]*CandW+PosW] &&
          ({base_reg, 3'd0} + {8'd0, window_lane[4:0]} <= LastStart);
      lane_source[window_lane] = row_data[window_lane[2:0]*CandW+:PosW];
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [     1:0] state_reg;
  reg [     1:0] state_next;
  reg [PosW-1:0] anchor_reg;
  reg [PosW-1:0] anchor_next;
  reg [PosW-1:0] match_pos_reg;
  reg [PosW-1:0] match_pos_next;
  reg [PosW-1:0] offset_reg;
  reg [PosW-1:0] offset_next;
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

  // --------------------------------------------------------------------------
  // Match selection
  // --------------------------------------------------------------------------
  // The first candidate of the window, or the first after the match that
  // ends in this cycle. A scan always starts at the base of its window.
  wire [4:0] select_offset = (state_reg == StateExtend) ?
      match_end[4:0] - {base_reg[1:0], 3'd0} : 5'd0;
  reg [4:0] found_lane;
  reg found;

  always @(*) begin
    found_lane = 5'd0;
    found      = 1'b0;
    for (select_lane = WindowLanes - 1; select_lane >= 0; select_lane = select_lane - 1) begin
      if (lane_valid[select_lane] && (select_lane[4:0] >= select_offset)) begin
        found_lane = select_lane[4:0];
        found      = 1'b1;
      end
    end
  end

  wire [PosW-1:0] found_pos = {base_reg, 3'd0} + {7'd0, found_lane};
  wire [PosW-1:0] found_source = lane_source[found_lane];
  wire [PosW-1:0] found_current = found_pos + 12'd4;
  wire [     8:0] next_base = base_reg + 9'd4;
  wire            window_end = (base_reg >= LastRow - 9'd3);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  reg             seq_push;
  reg             seq_last;
  reg             history_read;
  reg  [    11:0] source_addr;
  reg  [    11:0] current_addr;

  always @(*) begin
    state_next     = state_reg;
    anchor_next    = anchor_reg;
    match_pos_next = match_pos_reg;
    offset_next    = offset_reg;
    source_next    = source_reg;
    current_next   = current_reg;
    window_read    = 1'b0;
    window_base    = next_base;
    history_read   = 1'b0;
    source_addr    = found_source;
    current_addr   = found_current;
    seq_push       = 1'b0;
    seq_last       = 1'b0;
    case (state_reg)
      StateIdle: begin
        if (s_start) begin
          anchor_next = {PosW{1'b0}};
          window_read = 1'b1;
          window_base = 9'd0;
          state_next  = StateScan;
        end
      end
      StateScan: begin
        if (found) begin
          match_pos_next = found_pos;
          offset_next    = found_current - found_source;
          source_next    = found_source;
          current_next   = found_current;
          history_read   = 1'b1;
          window_read    = 1'b1;
          window_base    = found_current[PosW-1:3];
          state_next     = StateExtend;
        end else if (window_end) begin
          state_next = StateLast;
        end else begin
          window_read = 1'b1;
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
          // the queue is full, so the same chunk and window are read again
          history_read = 1'b1;
          source_addr  = source_reg;
          current_addr = current_reg;
          window_read  = 1'b1;
          window_base  = base_reg;
        end else begin
          seq_push    = 1'b1;
          anchor_next = match_end;
          if ({1'b0, match_end} > LastStart) begin
            state_next = StateLast;
          end else if (found) begin
            match_pos_next = found_pos;
            offset_next    = found_current - found_source;
            source_next    = found_source;
            current_next   = found_current;
            history_read   = 1'b1;
            window_read    = 1'b1;
            window_base    = found_current[PosW-1:3];
          end else if (window_end) begin
            state_next = StateLast;
          end else begin
            window_read = 1'b1;
            state_next  = StateScan;
          end
        end
      end
      default: begin
        if (s_seq_ready) begin
          seq_push   = 1'b1;
          seq_last   = 1'b1;
          state_next = StateIdle;
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_source_read_valid = history_read;
  assign m_source_read_addr = source_addr;
  assign m_current_read_valid = history_read;
  assign m_current_read_addr = current_addr;

  assign m_seq_valid = seq_push;
  assign m_seq_last = seq_last;
  assign m_seq_literal_start = anchor_reg;
  assign m_seq_literal_count  = seq_last ? PageBytes - {1'b0, anchor_reg} :
      {1'b0, match_pos_reg - anchor_reg};
  assign m_seq_offset = offset_reg;
  assign m_seq_match_length = match_end - match_pos_reg;

endmodule
