// ============================================================================
// hic_comp_engine.v : one LZ4 block compressor engine
// ============================================================================

`include "hic_defs.vh"

module hic_comp_engine #(
    parameter integer LINE_DEPTH = 4,
    parameter integer CTX_W = `HIC_CTX_W
) (
    input wire clk,
    input wire rst_n,

    // job start and input side
    output wire             m_free,
    output wire             m_in_bound,
    output wire [CTX_W-1:0] m_in_ctx,
    input  wire             s_start,
    input  wire [CTX_W-1:0] s_start_ctx,
    input  wire             s_in_cancel,

    // output side
    output wire             m_out_bound,
    output wire [CTX_W-1:0] m_out_ctx,
    input  wire             s_out_cancel,

    // input lines
    input  wire         s_line_valid,
    output wire         s_line_ready,
    input  wire [511:0] s_line_data,

    // output lines, data in the cycle after the take
    output wire         m_out_valid,
    input  wire         m_out_ready,
    output wire [  5:0] m_out_index,
    output wire [511:0] m_out_data,

    // status
    output wire                        m_status_valid,
    input  wire                        m_status_grant,
    output wire [       `HIC_CS_W-1:0] m_status,
    output wire [`HIC_BLOCK_LEN_W-1:0] m_length
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer SpaceW = $clog2(LINE_DEPTH + 1);
  localparam integer SlotW = (LINE_DEPTH > 1) ? $clog2(LINE_DEPTH) : 1;
  localparam integer IndexW = 6;
  localparam integer LineW = 512;
  localparam integer OutW = SlotW + IndexW;
  localparam integer LineFlops = 0;
  localparam integer StatusW = `HIC_CS_W;
  localparam integer LengthW = `HIC_BLOCK_LEN_W;

  localparam [1:0] FrontClear = 2'd0;
  localparam [1:0] FrontIdle = 2'd1;
  localparam [1:0] FrontIngest = 2'd2;
  localparam [1:0] FrontWait = 2'd3;

  localparam [1:0] BackIdle = 2'd0;
  localparam [1:0] BackParse = 2'd1;
  localparam [1:0] BackDrain = 2'd2;
  localparam [1:0] BackStatus = 2'd3;

  // --------------------------------------------------------------------------
  // Front job: input lines and hash pass
  // --------------------------------------------------------------------------
  // The front takes a job's lines into one page slot of the history and
  // candidate rows while the back parses the page in the other slot. A job
  // moves to the back when its last candidate row is written and the back is
  // idle, and the front is then free for the next job.
  reg [1:0] front_state_reg;
  reg [1:0] front_state_next;
  reg [CTX_W-1:0] front_ctx_reg;
  reg front_slot_reg;
  reg front_hashed_reg;
  reg [8:0] clear_row_reg;
  reg zero_reg;

  reg [1:0] back_state_reg;
  reg [1:0] back_state_next;
  reg [CTX_W-1:0] back_ctx_reg;
  reg back_slot_reg;
  reg [StatusW-1:0] status_reg;
  reg [StatusW-1:0] status_next;
  reg [LengthW-1:0] length_reg;
  reg [LengthW-1:0] length_next;

  wire hash_done;
  wire emit_done;
  wire emit_incomp;
  wire [11:0] emit_length;
  wire out_empty;

  wire in_bound = (front_state_reg == FrontIngest) || (front_state_reg == FrontWait);
  wire out_bound = (back_state_reg != BackIdle);
  wire front_cancel = s_in_cancel && in_bound;
  wire back_cancel = s_out_cancel && out_bound;
  wire front_abort = s_start || front_cancel;
  wire hashed = front_hashed_reg || hash_done;
  wire             handover = (front_state_reg == FrontWait) && hashed &&
      (back_state_reg == BackIdle) && !front_cancel;
  wire job_end = (back_state_reg == BackStatus) && m_status_grant && !back_cancel;
  wire parse_start = handover && !zero_reg;

  // The back logic is reset at the end of every job and held in reset while
  // it has no job, so a job that is handed over in the first idle cycle
  // still starts from a clean parse, sequence queue and encoder
  wire back_abort = back_cancel || job_end || ((back_state_reg == BackIdle) && !handover);

  // --------------------------------------------------------------------------
  // Input lines
  // --------------------------------------------------------------------------
  // A second line register takes the next line at any time, so engines that
  // share the input lane need not be offered lines in their own phase
  reg line_valid_reg;
  reg [511:0] line_data_reg;
  reg spare_valid_reg;
  reg [511:0] spare_data_reg;
  reg [5:0] line_number_reg;
  reg [2:0] word_select_reg;
  reg [6:0] lines_taken_reg;

  wire word_valid = (front_state_reg == FrontIngest) && line_valid_reg;
  wire line_end = word_valid && (word_select_reg == 3'd7);
  wire line_free = !line_valid_reg || line_end;
  wire ingest_last = line_end && (line_number_reg == 6'd63);
  wire line_take = s_line_valid && s_line_ready;
  wire [8:0] word_index = {line_number_reg, word_select_reg};
  wire [63:0] word_data = line_data_reg[word_select_reg*64+:64];

  assign s_line_ready = (front_state_reg == FrontIngest) && !lines_taken_reg[6] && !spare_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || front_abort) begin
      line_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
      lines_taken_reg <= 7'd0;
      word_select_reg <= 3'd0;
      line_number_reg <= 6'd0;
    end else begin
      if (line_take) begin
        lines_taken_reg <= lines_taken_reg + 7'd1;
      end
      if (line_free) begin
        line_valid_reg  <= line_take || spare_valid_reg;
        spare_valid_reg <= 1'b0;
      end else if (line_take) begin
        spare_valid_reg <= 1'b1;
      end
      if (word_valid) begin
        word_select_reg <= word_select_reg + 3'd1;
        if (line_end) begin
          line_number_reg <= line_number_reg + 6'd1;
        end
      end
    end
  end

  // The spare register is empty whenever a line is taken
  always @(posedge clk) begin
    if (line_free) begin
      line_data_reg <= spare_valid_reg ? spare_data_reg : s_line_data;
    end
    if (line_take && !line_free) begin
      spare_data_reg <= s_line_data;
    end
  end

  // --------------------------------------------------------------------------
  // Front control
  // --------------------------------------------------------------------------
  // The hash table is cleared once after reset. Between jobs the hash pass
  // scrubs one row a job instead, so no clear delays a job.
  always @(*) begin
    front_state_next = front_state_reg;
    case (front_state_reg)
      FrontClear: begin
        if (clear_row_reg == 9'd511) begin
          front_state_next = FrontIdle;
        end
      end
      FrontIdle: begin
        if (s_start) begin
          front_state_next = FrontIngest;
        end
      end
      FrontIngest: begin
        if (ingest_last) begin
          front_state_next = FrontWait;
        end
      end
      default: begin
        if (handover) begin
          front_state_next = FrontIdle;
        end
      end
    endcase
    if (front_cancel) begin
      front_state_next = FrontIdle;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      front_state_reg  <= FrontClear;
      front_hashed_reg <= 1'b0;
      clear_row_reg    <= 9'd0;
    end else begin
      front_state_reg <= front_state_next;
      if (front_abort || handover) begin
        front_hashed_reg <= 1'b0;
      end else if (hash_done) begin
        front_hashed_reg <= 1'b1;
      end
      if (front_state_reg == FrontClear) begin
        clear_row_reg <= clear_row_reg + 9'd1;
      end
    end
  end

  // The front writes the slot that the back is not reading
  always @(posedge clk) begin
    if (s_start) begin
      front_ctx_reg  <= s_start_ctx;
      front_slot_reg <= !back_slot_reg;
    end
  end

  // zero page
  always @(posedge clk) begin
    if (s_start) begin
      zero_reg <= 1'b1;
    end else if (word_valid && (word_data != 64'd0)) begin
      zero_reg <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Back control
  // --------------------------------------------------------------------------
  always @(*) begin
    back_state_next = back_state_reg;
    status_next     = status_reg;
    length_next     = length_reg;
    case (back_state_reg)
      BackIdle: begin
        if (handover) begin
          if (zero_reg) begin
            status_next     = `HIC_CS_ZERO;
            length_next     = {LengthW{1'b0}};
            back_state_next = BackStatus;
          end else begin
            back_state_next = BackParse;
          end
        end
      end
      BackParse: begin
        if (emit_incomp) begin
          status_next     = `HIC_CS_INCOMP;
          length_next     = {LengthW{1'b0}};
          back_state_next = BackDrain;
        end else if (emit_done) begin
          status_next     = `HIC_CS_BLOCK;
          length_next     = emit_length;
          back_state_next = BackDrain;
        end
      end
      BackDrain: begin
        if (out_empty) begin
          back_state_next = BackStatus;
        end
      end
      default: begin
        if (job_end) begin
          back_state_next = BackIdle;
        end
      end
    endcase
    if (back_cancel) begin
      back_state_next = BackIdle;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      back_state_reg <= BackIdle;
      back_slot_reg  <= 1'b0;
    end else begin
      back_state_reg <= back_state_next;
      if (handover) begin
        back_slot_reg <= front_slot_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (handover) begin
      back_ctx_reg <= front_ctx_reg;
    end
    status_reg <= status_next;
    length_reg <= length_next;
  end

  // --------------------------------------------------------------------------
  // History copies
  // --------------------------------------------------------------------------
  // Four copies give the parse its source and current windows and the
  // encoder the literals of two sequences in the same cycle.
  wire         history_write = word_valid && word_select_reg[0];
  wire [  8:0] history_row = {front_slot_reg, line_number_reg, word_select_reg[2:1]};
  wire [127:0] history_data = line_data_reg[word_select_reg[2:1]*128+:128];

  wire         source_read_valid;
  wire [ 11:0] source_read_addr;
  wire [127:0] source_data;
  wire         current_read_valid;
  wire [ 11:0] current_read_addr;
  wire [127:0] current_data;
  wire         literal_read_valid;
  wire [ 11:0] literal_read_addr;
  wire [127:0] literal_data;
  wire         pair_read_valid;
  wire [ 11:0] pair_read_addr;
  wire [127:0] pair_data;

  hic_comp_hist u_source_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_write_valid(history_write),
      .s_write_row  (history_row),
      .s_write_data (history_data),
      .s_read_valid (source_read_valid),
      .s_read_addr  ({back_slot_reg, source_read_addr}),
      .m_read_data  (source_data)
  );

  hic_comp_hist u_current_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_write_valid(history_write),
      .s_write_row  (history_row),
      .s_write_data (history_data),
      .s_read_valid (current_read_valid),
      .s_read_addr  ({back_slot_reg, current_read_addr}),
      .m_read_data  (current_data)
  );

  hic_comp_hist u_literal_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_write_valid(history_write),
      .s_write_row  (history_row),
      .s_write_data (history_data),
      .s_read_valid (literal_read_valid),
      .s_read_addr  ({back_slot_reg, literal_read_addr}),
      .m_read_data  (literal_data)
  );

  hic_comp_hist u_pair_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_write_valid(history_write),
      .s_write_row  (history_row),
      .s_write_data (history_data),
      .s_read_valid (pair_read_valid),
      .s_read_addr  ({back_slot_reg, pair_read_addr}),
      .m_read_data  (pair_data)
  );

  // --------------------------------------------------------------------------
  // Hash pass and candidate rows
  // --------------------------------------------------------------------------
  wire         cand_write_valid;
  wire [  8:0] cand_write_row;
  wire [127:0] cand_write_data;

  hic_comp_hash u_hash (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_abort      (front_abort),
      .s_clear_valid(front_state_reg == FrontClear),
      .s_clear_row  (clear_row_reg),
      .s_word_valid (word_valid),
      .s_word_index (word_index),
      .s_word_data  (word_data),
      .m_cand_valid (cand_write_valid),
      .m_cand_row   (cand_write_row),
      .m_cand_data  (cand_write_data),
      .m_done       (hash_done)
  );

  // --------------------------------------------------------------------------
  // Parse
  // --------------------------------------------------------------------------
  localparam integer SeqW = 85;
  localparam integer QueueDepth = 8;
  localparam integer QueueCountW = $clog2(QueueDepth + 1);
  localparam integer QueueRoomCount = QueueDepth - 3;
  localparam [QueueCountW-1:0] QueueRoom = QueueRoomCount[QueueCountW-1:0];

  wire [ 1:0] parse_count;
  wire        parse_ready;
  wire [ 1:0] parse_last;
  wire [23:0] parse_literal_start;
  wire [25:0] parse_literal_count;
  wire [23:0] parse_offset;
  wire [23:0] parse_match_length;

  hic_comp_parse u_parse (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_abort             (back_abort),
      .s_start             (parse_start),
      .s_slot              (handover ? front_slot_reg : back_slot_reg),
      .s_cand_write_valid  (cand_write_valid),
      .s_cand_write_slot   (front_slot_reg),
      .s_cand_write_row    (cand_write_row),
      .s_cand_write_data   (cand_write_data),
      .m_source_read_valid (source_read_valid),
      .m_source_read_addr  (source_read_addr),
      .s_source_data       (source_data),
      .m_current_read_valid(current_read_valid),
      .m_current_read_addr (current_read_addr),
      .s_current_data      (current_data),
      .m_seq_count         (parse_count),
      .s_seq_ready         (parse_ready),
      .m_seq_last          (parse_last),
      .m_seq_literal_start (parse_literal_start),
      .m_seq_literal_count (parse_literal_count),
      .m_seq_offset        (parse_offset),
      .m_seq_match_length  (parse_match_length)
  );

  // --------------------------------------------------------------------------
  // Sequence coding and queues
  // --------------------------------------------------------------------------
  // Sequences are registered, coded and written alternately to two queues,
  // so two can be written and two read in one cycle. A sequence is pushed
  // two cycles after the parse decides it, so the parse goes on only while
  // each queue has room for the two sequences in flight and one more.
  reg  [              1:0] code_valid_reg;
  reg  [              1:0] code_last_reg;
  reg  [             23:0] code_literal_start_reg;
  reg  [             25:0] code_literal_count_reg;
  reg  [             23:0] code_offset_reg;
  reg  [             23:0] code_match_length_reg;
  reg                      push_turn_reg;
  reg                      pop_turn_reg;
  wire [          2*8-1:0] code_token;
  wire [          2*5-1:0] code_header;
  wire [          2*8-1:0] code_literal_tail;
  wire [          2*5-1:0] code_trailer;
  wire [          2*8-1:0] code_match_tail;
  wire [         2*13-1:0] code_total;
  wire [       2*SeqW-1:0] code_data;
  wire [              1:0] queue_push;
  wire [       2*SeqW-1:0] queue_push_data;
  wire [              1:0] queue_full;
  wire [              1:0] queue_pop;
  wire [       2*SeqW-1:0] queue_pop_data;
  wire [              1:0] queue_empty;
  wire [2*QueueCountW-1:0] queue_count;
  wire [              1:0] emit_pop;
  wire [              1:0] emit_valid;
  wire [       2*SeqW-1:0] emit_data;

  assign parse_ready = (queue_count[0+:QueueCountW] <= QueueRoom) &&
      (queue_count[QueueCountW+:QueueCountW] <= QueueRoom);

  always @(posedge clk) begin
    if (!rst_n || back_abort) begin
      code_valid_reg <= 2'b00;
      push_turn_reg  <= 1'b0;
      pop_turn_reg   <= 1'b0;
    end else begin
      code_valid_reg <= {parse_count == 2'd2, parse_count != 2'd0};
      push_turn_reg  <= push_turn_reg ^ code_valid_reg[0] ^ code_valid_reg[1];
      pop_turn_reg   <= pop_turn_reg ^ (emit_pop == 2'd1);
    end
  end

  always @(posedge clk) begin
    if (parse_count != 2'd0) begin
      code_last_reg          <= parse_last;
      code_literal_start_reg <= parse_literal_start;
      code_literal_count_reg <= parse_literal_count;
      code_offset_reg        <= parse_offset;
      code_match_length_reg  <= parse_match_length;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_code
      hic_comp_code u_code (
          .s_last         (code_last_reg[lane]),
          .s_literal_count(code_literal_count_reg[lane*13+:13]),
          .s_match_length (code_match_length_reg[lane*12+:12]),
          .m_token        (code_token[lane*8+:8]),
          .m_header       (code_header[lane*5+:5]),
          .m_literal_tail (code_literal_tail[lane*8+:8]),
          .m_trailer      (code_trailer[lane*5+:5]),
          .m_match_tail   (code_match_tail[lane*8+:8]),
          .m_total        (code_total[lane*13+:13])
      );

      assign code_data[lane*SeqW+:SeqW] = {
        code_last_reg[lane],
        code_literal_start_reg[lane*12+:12],
        code_literal_count_reg[lane*13+:13],
        code_offset_reg[lane*12+:12],
        code_token[lane*8+:8],
        code_header[lane*5+:5],
        code_literal_tail[lane*8+:8],
        code_trailer[lane*5+:5],
        code_match_tail[lane*8+:8],
        code_total[lane*13+:13]
      };

      hic_fifo #(
          .WIDTH(SeqW),
          .DEPTH(QueueDepth)
      ) u_sequences (
          .clk      (clk),
          .rst_n    (rst_n && !back_abort),
          .push     (queue_push[lane]),
          .push_data(queue_push_data[lane*SeqW+:SeqW]),
          .full     (queue_full[lane]),
          .pop      (queue_pop[lane]),
          .pop_data (queue_pop_data[lane*SeqW+:SeqW]),
          .empty    (queue_empty[lane]),
          .count    (queue_count[lane*QueueCountW+:QueueCountW])
      );
    end
  endgenerate

  // The older of two registered sequences goes to the queue whose turn it is
  assign queue_push = push_turn_reg ? {code_valid_reg[0], code_valid_reg[1]} : code_valid_reg;
  assign queue_push_data = push_turn_reg ? {code_data[0+:SeqW], code_data[SeqW+:SeqW]} : code_data;

  assign emit_valid = pop_turn_reg ? {!queue_empty[0], !queue_empty[1]} : ~queue_empty;
  assign emit_data = pop_turn_reg ? {queue_pop_data[0+:SeqW], queue_pop_data[SeqW+:SeqW]} :
      queue_pop_data;
  assign queue_pop = pop_turn_reg ? {emit_pop == 2'd2 || emit_pop == 2'd1, emit_pop == 2'd2} :
      {emit_pop == 2'd2, emit_pop == 2'd2 || emit_pop == 2'd1};

  // --------------------------------------------------------------------------
  // Encoder and output lines
  // --------------------------------------------------------------------------
  wire              line_push;
  wire [       5:0] line_push_index;
  wire [     511:0] line_push_data;
  wire [SpaceW-1:0] out_count;
  wire              out_full;
  wire [  OutW-1:0] out_head;

  hic_comp_emit #(
      .LINE_DEPTH(LINE_DEPTH),
      .SEQ_W     (SeqW)
  ) u_emit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_abort             (back_abort),
      .m_done              (emit_done),
      .m_incomp            (emit_incomp),
      .m_length            (emit_length),
      .s_seq_valid         (emit_valid),
      .s_seq_data          (emit_data),
      .m_seq_pop           (emit_pop),
      .m_literal_read_valid(literal_read_valid),
      .m_literal_read_addr (literal_read_addr),
      .s_literal_data      (literal_data),
      .m_pair_read_valid   (pair_read_valid),
      .m_pair_read_addr    (pair_read_addr),
      .s_pair_data         (pair_data),
      .s_line_space        (LINE_DEPTH[SpaceW-1:0] - out_count),
      .m_line_valid        (line_push),
      .m_line_index        (line_push_index),
      .m_line_data         (line_push_data)
  );

  // The line queue holds the slot and index of each line, and the lines sit
  // in a register file read in the cycle of the take. A slot is written only
  // while its queue entry is free, so a slot is never read and written in one
  // cycle.
  reg  [SlotW-1:0] write_slot_reg;
  wire             line_write = line_push && !out_full;
  wire             out_take = m_out_valid && m_out_ready;
  wire [SlotW-1:0] read_slot = out_head[OutW-1-:SlotW];

  always @(posedge clk) begin
    if (!rst_n || back_cancel) begin
      write_slot_reg <= {SlotW{1'b0}};
    end else if (line_write) begin
      write_slot_reg <= (write_slot_reg == LINE_DEPTH[SlotW-1:0] - 1'b1) ? {SlotW{1'b0}} :
          write_slot_reg + 1'b1;
    end
  end

  hic_fifo #(
      .WIDTH(OutW),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n && !back_cancel),
      .push     (line_push),
      .push_data({write_slot_reg, line_push_index}),
      .full     (out_full),
      .pop      (out_take),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  hic_ram_1r1w #(
      .WIDTH     (LineW),
      .DEPTH     (LINE_DEPTH),
      .FLOP_LIMIT(LineFlops)
  ) u_line_data (
      .clk  (clk),
      .wen  (line_write),
      .waddr(write_slot_reg),
      .wdata(line_push_data),
      .ren  (out_take),
      .raddr(read_slot),
      .rdata(m_out_data)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_free         = (front_state_reg == FrontIdle);
  assign m_in_bound     = in_bound;
  assign m_in_ctx       = front_ctx_reg;
  assign m_out_bound    = out_bound;
  assign m_out_ctx      = back_ctx_reg;
  assign m_out_valid    = !out_empty;
  assign m_out_index    = out_head[IndexW-1:0];
  assign m_status_valid = (back_state_reg == BackStatus);
  assign m_status       = status_reg;
  assign m_length       = length_reg;

endmodule
