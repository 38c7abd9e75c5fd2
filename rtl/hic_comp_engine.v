// ============================================================================
// hic_comp_engine.v : one LZ4 block compressor engine
// ============================================================================

`include "hic_defs.vh"

module hic_comp_engine #(
    parameter integer TAG_W = 6,
    parameter integer LINE_DEPTH = 4,
    parameter integer CTX_W = `HIC_CTX_W
) (
    input wire clk,
    input wire rst_n,

    // job
    output wire             m_free,
    output wire             m_bound,
    output wire [CTX_W-1:0] m_ctx,
    input  wire             s_start,
    input  wire [CTX_W-1:0] s_start_ctx,
    input  wire             s_cancel,

    // input lines
    input  wire         s_line_valid,
    output wire         s_line_ready,
    input  wire [511:0] s_line_data,

    // output lines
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
  localparam integer OutW = 6 + 512;
  localparam [TAG_W-1:0] LastTag = {TAG_W{1'b1}};
  localparam [TAG_W-1:0] FirstTag = {{(TAG_W - 1) {1'b0}}, 1'b1};

  localparam [2:0] StateClear = 3'd0;
  localparam [2:0] StateIdle = 3'd1;
  localparam [2:0] StateIngest = 3'd2;
  localparam [2:0] StateHash = 3'd3;
  localparam [2:0] StateParse = 3'd4;
  localparam [2:0] StateDrain = 3'd5;
  localparam [2:0] StateStatus = 3'd6;

  // --------------------------------------------------------------------------
  // Job state
  // --------------------------------------------------------------------------
  reg  [                 2:0] state_reg;
  reg  [                 2:0] state_next;
  reg  [           CTX_W-1:0] ctx_reg;
  reg  [           TAG_W-1:0] tag_reg;
  reg  [           TAG_W-1:0] tag_next;
  reg  [                 8:0] clear_row_reg;
  reg  [                 8:0] clear_row_next;
  reg                         zero_reg;
  reg  [       `HIC_CS_W-1:0] status_reg;
  reg  [       `HIC_CS_W-1:0] status_next;
  reg  [`HIC_BLOCK_LEN_W-1:0] length_reg;
  reg  [`HIC_BLOCK_LEN_W-1:0] length_next;

  wire                        hash_done;
  wire                        emit_done;
  wire                        emit_incomp;
  wire [                11:0] emit_length;
  wire                        out_empty;

  wire                        bound = (state_reg != StateClear) && (state_reg != StateIdle);
  wire                        cancel = s_cancel && bound;
  wire                        job_end = (state_reg == StateStatus) && m_status_grant && !cancel;
  wire                        abort = s_start || cancel;
  wire                        parse_start = (state_reg == StateHash) && hash_done && !zero_reg;

  // --------------------------------------------------------------------------
  // Input lines
  // --------------------------------------------------------------------------
  reg                         line_valid_reg;
  reg  [               511:0] line_data_reg;
  reg  [                 5:0] line_number_reg;
  reg  [                 2:0] word_select_reg;
  reg  [                 6:0] lines_taken_reg;

  wire                        word_valid = (state_reg == StateIngest) && line_valid_reg;
  wire                        line_end = word_valid && (word_select_reg == 3'd7);
  wire                        ingest_last = line_end && (line_number_reg == 6'd63);
  wire                        line_take = s_line_valid && s_line_ready;
  wire [                 8:0] word_index = {line_number_reg, word_select_reg};
  wire [                63:0] word_data = line_data_reg[word_select_reg*64+:64];

  assign s_line_ready = (state_reg == StateIngest) && !lines_taken_reg[6] &&
      (!line_valid_reg || line_end);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      line_valid_reg  <= 1'b0;
      lines_taken_reg <= 7'd0;
      word_select_reg <= 3'd0;
      line_number_reg <= 6'd0;
    end else begin
      if (line_take) begin
        line_valid_reg  <= 1'b1;
        lines_taken_reg <= lines_taken_reg + 7'd1;
      end else if (line_end) begin
        line_valid_reg <= 1'b0;
      end
      if (word_valid) begin
        word_select_reg <= word_select_reg + 3'd1;
        if (line_end) begin
          line_number_reg <= line_number_reg + 6'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (line_take) begin
      line_data_reg <= s_line_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= StateClear;
      tag_reg       <= {TAG_W{1'b0}};
      clear_row_reg <= 9'd0;
    end else begin
      state_reg     <= state_next;
      tag_reg       <= tag_next;
      clear_row_reg <= clear_row_next;
    end
  end

  always @(posedge clk) begin
    if (s_start) begin
      ctx_reg <= s_start_ctx;
    end
    status_reg <= status_next;
    length_reg <= length_next;
  end

  // Every job has its own tag in the hash table, so entries of earlier jobs
  // never match. The table is cleared after reset and before a tag repeats.
  always @(*) begin
    state_next     = state_reg;
    tag_next       = tag_reg;
    clear_row_next = clear_row_reg;
    status_next    = status_reg;
    length_next    = length_reg;
    case (state_reg)
      StateClear: begin
        clear_row_next = clear_row_reg + 9'd1;
        if (clear_row_reg == 9'd511) begin
          tag_next   = FirstTag;
          state_next = StateIdle;
        end
      end
      StateIdle: begin
        if (s_start) begin
          state_next = StateIngest;
        end
      end
      StateIngest: begin
        if (ingest_last) begin
          state_next = StateHash;
        end
      end
      StateHash: begin
        if (hash_done) begin
          if (zero_reg) begin
            status_next = `HIC_CS_ZERO;
            length_next = {`HIC_BLOCK_LEN_W{1'b0}};
            state_next  = StateStatus;
          end else begin
            state_next = StateParse;
          end
        end
      end
      StateParse: begin
        if (emit_incomp) begin
          status_next = `HIC_CS_INCOMP;
          length_next = {`HIC_BLOCK_LEN_W{1'b0}};
          state_next  = StateDrain;
        end else if (emit_done) begin
          status_next = `HIC_CS_BLOCK;
          length_next = emit_length;
          state_next  = StateDrain;
        end
      end
      StateDrain: begin
        if (out_empty) begin
          state_next = StateStatus;
        end
      end
      default: begin
      end
    endcase
    if (cancel || job_end) begin
      if (tag_reg == LastTag) begin
        clear_row_next = 9'd0;
        state_next     = StateClear;
      end else begin
        tag_next   = tag_reg + 1'b1;
        state_next = StateIdle;
      end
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
  // History copies
  // --------------------------------------------------------------------------
  // Three copies give the parse its source and current windows and the
  // encoder its literals in the same cycle.
  wire         history_write = word_valid && word_select_reg[0];
  wire [  7:0] history_row = {line_number_reg, word_select_reg[2:1]};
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

  hic_comp_hist u_source_history (
      .clk          (clk),
      .s_write_valid(history_write),
      .s_write_row  (history_row),
      .s_write_data (history_data),
      .s_read_valid (source_read_valid),
      .s_read_addr  (source_read_addr),
      .m_read_data  (source_data)
  );

  hic_comp_hist u_current_history (
      .clk          (clk),
      .s_write_valid(history_write),
      .s_write_row  (history_row),
      .s_write_data (history_data),
      .s_read_valid (current_read_valid),
      .s_read_addr  (current_read_addr),
      .m_read_data  (current_data)
  );

  hic_comp_hist u_literal_history (
      .clk          (clk),
      .s_write_valid(history_write),
      .s_write_row  (history_row),
      .s_write_data (history_data),
      .s_read_valid (literal_read_valid),
      .s_read_addr  (literal_read_addr),
      .m_read_data  (literal_data)
  );

  // --------------------------------------------------------------------------
  // Hash pass and candidate rows
  // --------------------------------------------------------------------------
  wire         cand_write_valid;
  wire [  8:0] cand_write_row;
  wire [103:0] cand_write_data;

  hic_comp_hash #(
      .TAG_W(TAG_W)
  ) u_hash (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_abort      (abort),
      .s_tag        (tag_reg),
      .s_clear_valid(state_reg == StateClear),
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
  // Parse and sequence queue
  // --------------------------------------------------------------------------
  localparam integer SeqW = 1 + 12 + 13 + 12 + 12;

  wire            seq_push;
  wire            seq_full;
  wire            seq_pop;
  wire            seq_empty;
  wire [     3:0] seq_count;
  wire [SeqW-1:0] seq_push_data;
  wire [SeqW-1:0] seq_pop_data;
  wire            push_last;
  wire [    11:0] push_literal_start;
  wire [    12:0] push_literal_count;
  wire [    11:0] push_offset;
  wire [    11:0] push_match_length;

  hic_comp_parse u_parse (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_abort             (abort),
      .s_start             (parse_start),
      .s_cand_write_valid  (cand_write_valid),
      .s_cand_write_row    (cand_write_row),
      .s_cand_write_data   (cand_write_data),
      .m_source_read_valid (source_read_valid),
      .m_source_read_addr  (source_read_addr),
      .s_source_data       (source_data),
      .m_current_read_valid(current_read_valid),
      .m_current_read_addr (current_read_addr),
      .s_current_data      (current_data),
      .m_seq_valid         (seq_push),
      .s_seq_ready         (!seq_full),
      .m_seq_last          (push_last),
      .m_seq_literal_start (push_literal_start),
      .m_seq_literal_count (push_literal_count),
      .m_seq_offset        (push_offset),
      .m_seq_match_length  (push_match_length)
  );

  assign seq_push_data = {
    push_last, push_literal_start, push_literal_count, push_offset, push_match_length
  };

  hic_fifo #(
      .WIDTH(SeqW),
      .DEPTH(8)
  ) u_sequences (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .push     (seq_push),
      .push_data(seq_push_data),
      .full     (seq_full),
      .pop      (seq_pop),
      .pop_data (seq_pop_data),
      .empty    (seq_empty),
      .count    (seq_count)
  );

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
      .LINE_DEPTH(LINE_DEPTH)
  ) u_emit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_abort             (abort),
      .m_done              (emit_done),
      .m_incomp            (emit_incomp),
      .m_length            (emit_length),
      .s_seq_valid         (!seq_empty),
      .m_seq_pop           (seq_pop),
      .s_seq_last          (seq_pop_data[SeqW-1]),
      .s_seq_literal_start (seq_pop_data[SeqW-2-:12]),
      .s_seq_literal_count (seq_pop_data[SeqW-14-:13]),
      .s_seq_offset        (seq_pop_data[23:12]),
      .s_seq_match_length  (seq_pop_data[11:0]),
      .m_literal_read_valid(literal_read_valid),
      .m_literal_read_addr (literal_read_addr),
      .s_literal_data      (literal_data),
      .s_line_space        (LINE_DEPTH[SpaceW-1:0] - out_count),
      .m_line_valid        (line_push),
      .m_line_index        (line_push_index),
      .m_line_data         (line_push_data)
  );

  hic_fifo #(
      .WIDTH(OutW),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n && !abort),
      .push     (line_push),
      .push_data({line_push_index, line_push_data}),
      .full     (out_full),
      .pop      (m_out_valid && m_out_ready),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_free         = (state_reg == StateIdle);
  assign m_bound        = bound;
  assign m_ctx          = ctx_reg;
  assign m_out_valid    = !out_empty;
  assign m_out_index    = out_head[OutW-1-:6];
  assign m_out_data     = out_head[511:0];
  assign m_status_valid = (state_reg == StateStatus);
  assign m_status       = status_reg;
  assign m_length       = length_reg;

endmodule
