// ============================================================================
// hic_decomp_parse.v : LZ4 token parser of one decompressor
// ============================================================================

`include "hic_defs.vh"

module hic_decomp_parse (
    input wire clk,
    input wire rst_n,

    // job start
    input wire                        start,
    input wire [`HIC_BLOCK_LEN_W-1:0] start_length,

    // block lines in order
    input  wire                   s_line_valid,
    output wire                   s_line_ready,
    input  wire [`HIC_DATA_W-1:0] s_line_data,

    // one output step of literals and the match behind them
    output wire         m_rec_valid,
    input  wire         m_rec_ready,
    output wire [127:0] m_rec_literals,
    output wire [  4:0] m_rec_count,
    output wire [ 12:0] m_rec_match,
    output wire [ 11:0] m_rec_offset,

    // outcome
    output wire                  finished,
    output wire                  failed,
    output wire [`HIC_MAL_W-1:0] reason
);

  localparam integer WindowBytes = 128;
  localparam integer LineBytes = 64;
  localparam integer FillW = 8;
  localparam integer PosW = 13;
  localparam integer AccW = 14;
  localparam integer ConsumeW = 5;
  localparam integer PageBytes = 4096;
  localparam integer ScanBytes = 8;
  localparam integer ParseBytes = 32;

  // ----------------------------------------------------------------------------
  // States
  // ----------------------------------------------------------------------------
  localparam integer StateW = 3;
  localparam [StateW-1:0] StIdle = 3'd0;
  localparam [StateW-1:0] StToken = 3'd1;
  localparam [StateW-1:0] StLitRun = 3'd2;
  localparam [StateW-1:0] StLitExt = 3'd3;
  localparam [StateW-1:0] StMatchExt = 3'd4;
  localparam [StateW-1:0] StDone = 3'd5;
  localparam [StateW-1:0] StError = 3'd6;

  localparam [PosW-1:0] PageEnd = PageBytes[PosW-1:0];

  reg  [       StateW-1:0] state_reg;
  reg  [8*WindowBytes-1:0] window_reg;
  reg  [        FillW-1:0] fill_reg;
  reg  [         PosW-1:0] remaining_reg;
  reg  [              6:0] lines_left_reg;
  reg  [         PosW-1:0] out_pos_reg;
  reg  [         AccW-1:0] literal_left_reg;
  reg  [              3:0] token_match_reg;
  reg  [         AccW-1:0] match_acc_reg;
  reg  [            127:0] held_literals_reg;
  reg  [              4:0] held_count_reg;
  reg  [             11:0] held_offset_reg;
  reg  [         PosW-1:0] held_start_reg;
  reg  [   `HIC_MAL_W-1:0] reason_reg;

  // ----------------------------------------------------------------------------
  // Window bytes
  // ----------------------------------------------------------------------------
  wire [              7:0] win               [0:ParseBytes-1];
  genvar b;
  generate
    for (b = 0; b < ParseBytes; b = b + 1) begin : g_win
      assign win[b] = window_reg[8*b+:8];
    end
  endgenerate

  wire enough = (fill_reg >= ParseBytes[FillW-1:0]) || (lines_left_reg == 7'd0);

  // ----------------------------------------------------------------------------
  // Literal run of this step
  // ----------------------------------------------------------------------------
  wire in_token = (state_reg == StToken);
  wire [3:0] token_literal = win[0][7:4];
  wire [3:0] token_match = win[0][3:0];
  wire token_ext = (token_literal == 4'hf);
  wire token_long = token_ext && (win[1] == 8'hff);

  wire [AccW-1:0] run_length = in_token ?
      (token_ext ? (14'd15 + {6'd0, win[1]}) : {10'd0, token_literal}) : literal_left_reg;
  wire [1:0] run_base = in_token ? (token_ext ? 2'd2 : 2'd1) : 2'd0;
  wire [3:0] run_match = in_token ? token_match : token_match_reg;
  wire run_split = (run_length > 14'd16);

  // Literal bytes start at window byte 0, 1 or 2.
  wire [127:0] literals_at0 = window_reg[127:0];
  wire [127:0] literals_at1 = window_reg[135:8];
  wire [127:0] literals_at2 = window_reg[143:16];
  wire [127:0] run_literals = (run_base == 2'd2) ? literals_at2 :
      (run_base == 2'd1) ? literals_at1 : literals_at0;

  // ----------------------------------------------------------------------------
  // Offset and match length behind a final literal step
  // ----------------------------------------------------------------------------
  wire [4:0] final_count = run_length[4:0];
  wire [ConsumeW-1:0] offset_at = {3'd0, run_base} + final_count;
  wire [PosW-1:0] offset_end = {8'd0, offset_at};
  wire [7:0] offset_low = window_reg[8*offset_at+:8];
  wire [7:0] offset_high = window_reg[8*(offset_at+5'd1)+:8];
  wire [7:0] match_byte = window_reg[8*(offset_at+5'd2)+:8];
  wire [15:0] offset_value = {offset_high, offset_low};
  wire [PosW-1:0] match_start = out_pos_reg + {8'd0, final_count};
  wire is_last = (offset_end == remaining_reg);
  wire offset_short = (offset_end + 13'd2 > remaining_reg);
  wire match_ext = (run_match == 4'hf);
  wire match_ext_short = (offset_end + 13'd3 > remaining_reg);
  wire match_long = match_ext && (match_byte == 8'hff);
  wire [AccW-1:0] match_short_length = match_ext ? (14'd19 + {6'd0, match_byte}) :
      {10'd0, run_match} + 14'd4;
  wire offset_zero = (offset_value == 16'd0);
  wire offset_far = ({3'd0, offset_value} > {6'd0, match_start});
  wire [AccW:0] match_end = {2'd0, match_start} + {1'b0, match_short_length};
  wire match_over = (match_end > {2'd0, PageEnd});
  wire [AccW:0] long_end = {2'd0, match_start} + 15'd274;
  wire long_over = (long_end > {2'd0, PageEnd});

  // ----------------------------------------------------------------------------
  // Length extension scan
  // ----------------------------------------------------------------------------
  reg [3:0] scan_run;
  integer scan;
  always @(*) begin
    scan_run = ScanBytes[3:0];
    for (scan = ScanBytes - 1; scan >= 0; scan = scan - 1) begin
      if (win[scan] != 8'hff) begin
        scan_run = scan[3:0];
      end
    end
  end

  wire [7:0] scan_last = window_reg[8*scan_run+:8];
  wire [AccW-1:0] scan_sum = {2'd0, scan_run, 8'd0} - {10'd0, scan_run} + {6'd0, scan_last};
  wire scan_fit = ({9'd0, scan_run} < remaining_reg) && (scan_run != ScanBytes[3:0]);
  wire scan_short = (remaining_reg < ScanBytes[PosW-1:0]);
  wire [AccW-1:0] scan_acc = (state_reg == StLitExt) ? literal_left_reg : match_acc_reg;
  wire [AccW:0] scan_total = {1'b0, scan_acc} + {1'b0, scan_sum};
  wire [AccW:0] scan_more = {1'b0, scan_acc} + 15'd2040;
  wire [ConsumeW-1:0] scan_consume = {1'b0, scan_run} + 5'd1;

  // ----------------------------------------------------------------------------
  // Checks of the literal run
  // ----------------------------------------------------------------------------
  wire [AccW:0] run_out_end = {2'd0, out_pos_reg} + {1'b0, run_length};
  wire run_out_over = (run_out_end > {2'd0, PageEnd});
  wire [AccW:0] run_in_end = {{(AccW - 1) {1'b0}}, run_base} + {1'b0, run_length};
  wire run_in_over = (run_in_end > {2'd0, remaining_reg});
  wire [AccW:0] token_long_end = {2'd0, out_pos_reg} + 15'd270;

  wire [AccW:0] ext_lit_end = {2'd0, out_pos_reg} + scan_total;
  wire [AccW:0] ext_lit_in = scan_total + {10'd0, scan_consume};
  wire [AccW:0] ext_match_end = {2'd0, held_start_reg} + scan_total;
  wire [AccW:0] ext_more_lit_end = {2'd0, out_pos_reg} + scan_more;
  wire [AccW:0] ext_more_match_end = {2'd0, held_start_reg} + scan_more;

  // ----------------------------------------------------------------------------
  // Step decision
  // ----------------------------------------------------------------------------
  reg emit;
  reg emit_held;
  reg [4:0] emit_count;
  reg [PosW-1:0] emit_match;
  reg [ConsumeW-1:0] consume;
  reg [StateW-1:0] state_next;
  reg [`HIC_MAL_W-1:0] fault;
  reg fault_valid;
  reg to_run;
  reg [AccW-1:0] run_left_next;
  reg to_match_ext;
  reg scan_step;
  reg [AccW-1:0] scan_acc_next;

  always @(*) begin
    emit          = 1'b0;
    emit_held     = 1'b0;
    emit_count    = 5'd0;
    emit_match    = {PosW{1'b0}};
    consume       = {ConsumeW{1'b0}};
    state_next    = state_reg;
    fault         = `HIC_MAL_NONE;
    fault_valid   = 1'b0;
    to_run        = 1'b0;
    run_left_next = literal_left_reg;
    to_match_ext  = 1'b0;
    scan_step     = 1'b0;
    scan_acc_next = scan_acc;

    case (state_reg)
      StToken, StLitRun: begin
        if (in_token && remaining_reg == {PosW{1'b0}}) begin
          // input ended at a sequence boundary
          if (out_pos_reg == PageEnd) begin
            state_next = StDone;
          end else begin
            fault_valid = 1'b1;
            fault       = `HIC_MAL_IN_SHORT;
          end
        end else if (in_token && token_ext && remaining_reg < 13'd2) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_IN_OVER;
        end else if (in_token && token_long) begin
          if (token_long_end > {2'd0, PageEnd}) begin
            fault_valid = 1'b1;
            fault       = `HIC_MAL_OUT_OVER;
          end else begin
            consume       = 5'd2;
            scan_acc_next = 14'd270;
            state_next    = StLitExt;
          end
        end else if (in_token && run_out_over) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_OUT_OVER;
        end else if (in_token && run_in_over) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_IN_OVER;
        end else if (run_split) begin
          // sixteen literals, more of the run follow
          emit          = 1'b1;
          emit_count    = 5'd16;
          consume       = {3'd0, run_base} + 5'd16;
          to_run        = 1'b1;
          run_left_next = run_length - 14'd16;
          state_next    = StLitRun;
        end else if (is_last) begin
          emit       = (final_count != 5'd0);
          emit_count = final_count;
          consume    = offset_at;
          if (match_start == PageEnd) begin
            state_next = StDone;
          end else begin
            fault_valid = 1'b1;
            fault       = `HIC_MAL_IN_SHORT;
          end
        end else if (offset_short || (match_ext && match_ext_short)) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_IN_OVER;
        end else if (offset_zero) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_ZERO_OFS;
        end else if (offset_far) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_FAR_OFS;
        end else if (match_long) begin
          if (long_over) begin
            fault_valid = 1'b1;
            fault       = `HIC_MAL_OUT_OVER;
          end else begin
            consume       = offset_at + 5'd3;
            to_match_ext  = 1'b1;
            scan_acc_next = 14'd274;
            state_next    = StMatchExt;
          end
        end else if (match_over) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_OUT_OVER;
        end else begin
          emit       = 1'b1;
          emit_count = final_count;
          emit_match = match_short_length[PosW-1:0];
          consume    = offset_at + (match_ext ? 5'd3 : 5'd2);
          state_next = StToken;
        end
      end

      StLitExt, StMatchExt: begin
        if (scan_fit) begin
          consume = scan_consume;
          if (state_reg == StLitExt) begin
            if (ext_lit_end > {2'd0, PageEnd}) begin
              fault_valid = 1'b1;
              fault       = `HIC_MAL_OUT_OVER;
            end else if (ext_lit_in > {2'd0, remaining_reg}) begin
              fault_valid = 1'b1;
              fault       = `HIC_MAL_IN_OVER;
            end else begin
              to_run        = 1'b1;
              run_left_next = scan_total[AccW-1:0];
              state_next    = StLitRun;
            end
          end else begin
            if (ext_match_end > {2'd0, PageEnd}) begin
              fault_valid = 1'b1;
              fault       = `HIC_MAL_OUT_OVER;
            end else begin
              emit       = 1'b1;
              emit_held  = 1'b1;
              emit_count = held_count_reg;
              emit_match = scan_total[PosW-1:0];
              state_next = StToken;
            end
          end
        end else if (scan_short) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_IN_OVER;
        end else if ((state_reg == StLitExt) ? (ext_more_lit_end > {2'd0, PageEnd}) :
                     (ext_more_match_end > {2'd0, PageEnd})) begin
          fault_valid = 1'b1;
          fault       = `HIC_MAL_OUT_OVER;
        end else begin
          consume       = ScanBytes[ConsumeW-1:0];
          scan_step     = 1'b1;
          scan_acc_next = scan_more[AccW-1:0];
        end
      end

      default: begin
      end
    endcase

    if (fault_valid) begin
      emit       = 1'b0;
      consume    = {ConsumeW{1'b0}};
      state_next = StError;
    end
  end

  // A step that emits waits for room, and every step waits for enough bytes.
  wire parsing = (state_reg == StToken) || (state_reg == StLitRun) ||
      (state_reg == StLitExt) || (state_reg == StMatchExt);
  wire advance = parsing && enough && (!emit || m_rec_ready);

  assign m_rec_valid    = parsing && enough && emit;
  assign m_rec_literals = emit_held ? held_literals_reg : run_literals;
  assign m_rec_count    = emit_count;
  assign m_rec_match    = emit_match;
  assign m_rec_offset   = emit_held ? held_offset_reg : offset_value[11:0];

  // ----------------------------------------------------------------------------
  // Window refill and shift
  // ----------------------------------------------------------------------------
  wire draining = (state_reg == StError) || (state_reg == StDone);
  wire line_take = s_line_valid && s_line_ready;
  wire line_append = line_take && !draining;
  assign s_line_ready = (state_reg != StIdle) && (lines_left_reg != 7'd0) &&
      (draining || fill_reg <= LineBytes[FillW-1:0]);

  wire [ConsumeW-1:0] consumed = advance ? consume : {ConsumeW{1'b0}};
  wire window_load = line_append || (consumed != {ConsumeW{1'b0}});

  // The window shifts only in a cycle that appends a line or consumes bytes
  reg [8*WindowBytes-1:0] line_placed;
  reg [8*WindowBytes-1:0] line_bytes;
  reg [8*WindowBytes-1:0] window_next;

  always @(*) begin
    line_placed = {(8 * WindowBytes) {1'b0}};
    line_bytes  = {(8 * WindowBytes) {1'b0}};
    window_next = window_reg;
    if (window_load) begin
      line_placed = {{(8 * (WindowBytes - LineBytes)) {1'b0}}, s_line_data} << {fill_reg, 3'd0};
      line_bytes  = {8 * WindowBytes{line_append}} & ({8 * WindowBytes{1'b1}} << {fill_reg, 3'd0});
      window_next = ((line_placed & line_bytes) | (window_reg & ~line_bytes)) >> {consumed, 3'd0};
    end
  end

  wire [FillW-1:0] fill_added = fill_reg + (line_append ? LineBytes[FillW-1:0] : {FillW{1'b0}});

  // ----------------------------------------------------------------------------
  // Registers
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= StIdle;
      fill_reg         <= {FillW{1'b0}};
      remaining_reg    <= {PosW{1'b0}};
      lines_left_reg   <= 7'd0;
      out_pos_reg      <= {PosW{1'b0}};
      literal_left_reg <= {AccW{1'b0}};
      token_match_reg  <= 4'd0;
      match_acc_reg    <= {AccW{1'b0}};
      reason_reg       <= `HIC_MAL_NONE;
    end else if (start) begin
      state_reg      <= StToken;
      fill_reg       <= {FillW{1'b0}};
      remaining_reg  <= {1'b0, start_length};
      lines_left_reg <= {1'b0, start_length[11:6]} + {6'd0, |start_length[5:0]};
      out_pos_reg    <= {PosW{1'b0}};
      reason_reg     <= `HIC_MAL_NONE;
    end else begin
      fill_reg      <= fill_added - {3'd0, consumed};
      remaining_reg <= remaining_reg - {8'd0, consumed};
      if (line_take) begin
        lines_left_reg <= lines_left_reg - 7'd1;
      end
      if (advance) begin
        state_reg <= state_next;
        if (fault_valid) begin
          reason_reg <= fault;
        end
        if (emit) begin
          out_pos_reg <= out_pos_reg + {8'd0, emit_count} + emit_match;
        end
        if (to_run) begin
          literal_left_reg <= run_left_next;
        end
        if (in_token) begin
          token_match_reg <= token_match;
        end
        if (state_next == StLitExt && state_reg == StToken) begin
          literal_left_reg <= scan_acc_next;
        end
        if (state_reg == StLitExt && scan_step) begin
          literal_left_reg <= scan_acc_next;
        end
        if (to_match_ext || (state_reg == StMatchExt && scan_step)) begin
          match_acc_reg <= scan_acc_next;
        end
      end
    end
  end

  // Data registers need no reset.
  always @(posedge clk) begin
    if (window_load) begin
      window_reg <= window_next;
    end
    if (advance && to_match_ext) begin
      held_literals_reg <= run_literals;
      held_count_reg    <= final_count;
      held_offset_reg   <= offset_value[11:0];
      held_start_reg    <= match_start;
    end
  end

  assign finished = draining && (lines_left_reg == 7'd0);
  assign failed   = (state_reg == StError);
  assign reason   = reason_reg;

endmodule
