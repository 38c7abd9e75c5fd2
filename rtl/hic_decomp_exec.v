// ============================================================================
// hic_decomp_exec.v : LZ4 output writer and history of one decompressor
// ============================================================================

`include "hic_defs.vh"

module hic_decomp_exec (
    input wire clk,
    input wire rst_n,

    // job start
    input wire start,

    // output steps from the parser
    input  wire         s_rec_valid,
    output wire         s_rec_ready,
    input  wire [127:0] s_rec_literals,
    input  wire [  4:0] s_rec_count,
    input  wire [ 12:0] s_rec_match,
    input  wire [ 11:0] s_rec_offset,

    // finished page lines in order, data in the cycle after the take
    output wire                           m_line_valid,
    input  wire                           m_line_ready,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] m_line_index,
    output wire [        `HIC_DATA_W-1:0] m_line_data,

    output wire idle
);

  localparam integer RecW = 128 + 5 + 13 + 12;
  localparam integer RecDepth = 4;
  localparam integer OutDepth = 3;
  localparam integer SlotW = 2;
  localparam integer OutW = SlotW + `HIC_LINE_IN_PAGE_W;
  localparam integer LineWords = `HIC_DATA_W / 128;
  localparam integer LineFlops = 0;
  localparam integer PosW = 13;
  localparam integer SelW = 7;
  localparam integer Lanes = 16;
  localparam integer RecentBytes = 48;
  localparam integer WordW = 128;
  localparam integer BankDepth = 128;

  // Select codes of an output byte
  localparam integer SelRecent = 16;
  localparam integer SelRam = 64;

  // ----------------------------------------------------------------------------
  // Step queue
  // ----------------------------------------------------------------------------
  wire            rec_full;
  wire            rec_empty;
  wire [RecW-1:0] rec_head;
  wire            rec_pop;
  wire [     2:0] rec_count;

  hic_fifo #(
      .WIDTH(RecW),
      .DEPTH(RecDepth)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (s_rec_valid && !rec_full),
      .push_data({s_rec_offset, s_rec_match, s_rec_count, s_rec_literals}),
      .full     (rec_full),
      .pop      (rec_pop),
      .pop_data (rec_head),
      .empty    (rec_empty),
      .count    (rec_count)
  );

  assign s_rec_ready = !rec_full;

  wire [127:0] fifo_literals = rec_head[127:0];
  wire [  4:0] fifo_count = rec_head[132:128];
  wire [ 12:0] fifo_match = rec_head[145:133];
  wire [ 11:0] fifo_offset = rec_head[157:146];

  // ----------------------------------------------------------------------------
  // Pattern stage: match byte phases of the step at the queue head
  // ----------------------------------------------------------------------------
  // Offsets below 16 repeat a pattern of offset bytes, so match byte j reads
  // pattern byte j mod offset. The remainder is found by restoring division.
  function automatic [3:0] pattern_index(input [3:0] index, input [3:0] period);
    reg [7:0] value;
    integer shift;
    begin
      value = {4'd0, index};
      for (shift = 3; shift >= 0; shift = shift - 1) begin
        if (value >= ({4'd0, period} << shift)) begin
          value = value - ({4'd0, period} << shift);
        end
      end
      pattern_index = value[3:0];
    end
  endfunction

  reg                   head_valid_reg;
  wire                  head_pop;
  wire                  head_load;
  reg     [Lanes*4-1:0] fifo_first_phase;
  reg     [Lanes*4-1:0] fifo_next_phase;
  integer               phase_lane;
  always @(*) begin : phase_calc
    reg [3:0] j;
    reg short_period;
    phase_lane = 0;
    short_period = (fifo_offset < 12'd16);
    j = 4'd0;
    fifo_first_phase = {(Lanes * 4) {1'b0}};
    fifo_next_phase = {(Lanes * 4) {1'b0}};
    if (head_load) begin
      for (phase_lane = 0; phase_lane < Lanes; phase_lane = phase_lane + 1) begin
        j = phase_lane[3:0] - fifo_count[3:0];
        fifo_first_phase[phase_lane*4+:4] = short_period ? pattern_index(j, fifo_offset[3:0]) : j;
        fifo_next_phase[phase_lane*4+:4] = short_period ?
            pattern_index(phase_lane[3:0], fifo_offset[3:0]) : phase_lane[3:0];
      end
    end
  end

  reg [      127:0] head_literals;
  reg [        4:0] head_count;
  reg [       12:0] head_match;
  reg [       11:0] head_offset;
  reg [Lanes*4-1:0] head_first_phase;
  reg [Lanes*4-1:0] head_next_phase;

  assign head_load = !rec_empty && (!head_valid_reg || head_pop);
  assign rec_pop   = head_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else if (head_load) begin
      head_valid_reg <= 1'b1;
    end else if (head_pop) begin
      head_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_literals    <= fifo_literals;
      head_count       <= fifo_count;
      head_match       <= fifo_match;
      head_offset      <= fifo_offset;
      head_first_phase <= fifo_first_phase;
      head_next_phase  <= fifo_next_phase;
    end
  end

  // ----------------------------------------------------------------------------
  // Issue stage: step sizes, source position and byte selects
  // ----------------------------------------------------------------------------
  reg match_busy_reg;
  reg [12:0] match_left_reg;
  reg [11:0] match_offset_reg;
  reg [PosW-1:0] pos_reg;
  reg [Lanes*4-1:0] match_phase_reg;

  wire out_full;
  wire out_empty;
  wire [1:0] out_count;

  // At most one line completes among this step and the two ahead of it, so a
  // step issues only while two of the three output slots are free.
  wire out_room = (out_count <= 2'd1);
  wire have_step = match_busy_reg || head_valid_reg;
  wire issue = have_step && out_room;

  wire [4:0] step_count = match_busy_reg ? 5'd0 : head_count;
  wire [12:0] step_match_total = match_busy_reg ? match_left_reg : head_match;
  wire [11:0] step_offset = match_busy_reg ? match_offset_reg : head_offset;
  wire [4:0] step_space = 5'd16 - step_count;
  wire [ 4:0] step_take = (step_match_total > {8'd0, step_space}) ? step_space :
      step_match_total[4:0];
  wire [4:0] step_bytes = step_count + step_take;
  wire [12:0] step_match_left = step_match_total - {8'd0, step_take};
  wire [PosW-1:0] step_end = pos_reg + {8'd0, step_bytes};
  wire [11:0] source = pos_reg[11:0] + {7'd0, step_count} - step_offset;
  wire word_done = (step_end[PosW-1:4] != pos_reg[PosW-1:4]);
  wire [Lanes*4-1:0] step_phase = match_busy_reg ? match_phase_reg : head_first_phase;

  assign head_pop = issue && !match_busy_reg;

  // A source written in the last three cycles can still be missing from the
  // history macro, so the last 48 output bytes are taken from recent_reg.
  reg [Lanes*SelW-1:0] step_select;
  integer lane;
  always @(*) begin : select_calc
    reg [3:0] k;
    reg signed [PosW+1:0] back;
    reg [4:0] ram_byte;
    reg [3:0] own_byte;
    step_select = {(Lanes * SelW) {1'b0}};
    k = 4'd0;
    back = {(PosW + 2) {1'b0}};
    ram_byte = 5'd0;
    own_byte = 4'd0;
    for (lane = 0; lane < Lanes; lane = lane + 1) begin
      if (issue) begin
        k = step_phase[lane*4+:4];
        back = $signed({3'b000, step_offset}) - $signed({10'd0, step_count}) - $signed({11'd0, k});
        ram_byte = {1'b0, source[3:0]} + {1'b0, k};
        own_byte = step_count[3:0] + k - step_offset[3:0];
        if (lane[4:0] < step_count) begin
          step_select[lane*SelW+:SelW] = lane[SelW-1:0];
        end else if (back <= 0) begin
          step_select[lane*SelW+:SelW] = {3'd0, own_byte};
        end else if (back <= $signed(15'd48)) begin
          step_select[lane*SelW+:SelW] = SelRecent[SelW-1:0] + back[SelW-1:0] - 7'd1;
        end else begin
          step_select[lane*SelW+:SelW] = SelRam[SelW-1:0] + {2'b00, source[4] ^ ram_byte[4], ram_byte[3:0]};
        end
      end
    end
  end

  // History reads of the two words that hold the source
  wire [7:0] source_word = source[11:4];
  wire       history_read = issue && (step_take != 5'd0);
  wire [6:0] even_read_addr = source_word[7:1] + {6'd0, source_word[0]};
  wire [6:0] odd_read_addr = source_word[7:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      match_busy_reg   <= 1'b0;
      match_left_reg   <= 13'd0;
      match_offset_reg <= 12'd0;
      match_phase_reg  <= {(Lanes * 4) {1'b0}};
      pos_reg          <= {PosW{1'b0}};
    end else if (start) begin
      match_busy_reg <= 1'b0;
      pos_reg        <= {PosW{1'b0}};
    end else if (issue) begin
      match_busy_reg   <= (step_match_left != 13'd0);
      match_left_reg   <= step_match_left;
      match_offset_reg <= step_offset;
      pos_reg          <= step_end;
      if (!match_busy_reg) begin
        match_phase_reg <= head_next_phase;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Data stage
  // ----------------------------------------------------------------------------
  reg                  data_valid_reg;
  reg [Lanes*SelW-1:0] data_select_reg;
  reg [         127:0] data_literals_reg;
  reg [           4:0] data_bytes_reg;
  reg                  data_word_done_reg;
  reg [           7:0] data_word_reg;
  reg [           3:0] data_word_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg     <= 1'b0;
      data_word_done_reg <= 1'b0;
    end else begin
      data_valid_reg     <= issue && !start;
      data_word_done_reg <= issue && !start && word_done;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      data_select_reg     <= step_select;
      data_literals_reg   <= head_literals;
      data_bytes_reg      <= step_bytes;
      data_word_reg       <= step_end[11:4] - 8'd1;
      data_word_shift_reg <= step_end[3:0];
    end
  end

  wire [WordW-1:0] even_rdata;
  wire [WordW-1:0] odd_rdata;

  // recent_reg byte d is the output byte d+1 places before the write position
  reg [8*RecentBytes-1:0] recent_reg;

  wire [8*(Lanes+RecentBytes+32)-1:0] source_bytes = {
    odd_rdata, even_rdata, recent_reg, data_literals_reg
  };

  reg [8*Lanes-1:0] out_bytes;
  integer out_lane;
  always @(*) begin
    out_lane = 0;
    out_bytes = {(8 * Lanes) {1'b0}};
    if (data_valid_reg) begin
      for (out_lane = 0; out_lane < Lanes; out_lane = out_lane + 1) begin
        out_bytes[8*out_lane+:8] = source_bytes[8*data_select_reg[out_lane*SelW+:SelW]+:8];
      end
    end
  end

  // Newest byte first, then the older history
  reg [8*Lanes-1:0] out_reversed;
  integer rev;
  always @(*) begin
    for (rev = 0; rev < Lanes; rev = rev + 1) begin
      out_reversed[8*rev+:8] = out_bytes[8*(Lanes-1-rev)+:8];
    end
  end

  wire [8*(Lanes+RecentBytes)-1:0] recent_joined = {recent_reg, out_reversed};
  wire [4:0] recent_skip = 5'd16 - data_bytes_reg;
  reg [8*RecentBytes-1:0] recent_next;
  integer distance;
  always @(*) begin
    distance = 0;
    recent_next = recent_reg;
    if (data_valid_reg) begin
      for (distance = 0; distance < RecentBytes; distance = distance + 1) begin
        recent_next[8*distance+:8] = recent_joined[8*(distance+$signed({27'd0, recent_skip}))+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (data_valid_reg) begin
      recent_reg <= recent_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Write stage: completed word to the history and the line buffer
  // ----------------------------------------------------------------------------
  reg       write_valid_reg;
  reg [7:0] write_word_reg;
  reg [3:0] write_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= data_word_done_reg && !start;
    end
  end

  always @(posedge clk) begin
    if (data_word_done_reg) begin
      write_word_reg  <= data_word_reg;
      write_shift_reg <= data_word_shift_reg;
    end
  end

  reg [8*RecentBytes-1:0] word_window;
  reg [WordW-1:0] write_data;
  integer wb;
  always @(*) begin
    wb = 0;
    word_window = {(8 * RecentBytes) {1'b0}};
    write_data  = {WordW{1'b0}};
    if (write_valid_reg) begin
      word_window = recent_reg >> {write_shift_reg, 3'd0};
      for (wb = 0; wb < 16; wb = wb + 1) begin
        write_data[8*wb+:8] = word_window[8*(15-wb)+:8];
      end
    end
  end

  hic_ram_1r1w #(
      .WIDTH(WordW),
      .DEPTH(BankDepth)
  ) u_even (
      .clk  (clk),
      .wen  (write_valid_reg && !write_word_reg[0]),
      .waddr(write_word_reg[7:1]),
      .wdata(write_data),
      .ren  (history_read),
      .raddr(even_read_addr),
      .rdata(even_rdata)
  );

  hic_ram_1r1w #(
      .WIDTH(WordW),
      .DEPTH(BankDepth)
  ) u_odd (
      .clk  (clk),
      .wen  (write_valid_reg && write_word_reg[0]),
      .waddr(write_word_reg[7:1]),
      .wdata(write_data),
      .ren  (history_read),
      .raddr(odd_read_addr),
      .rdata(odd_rdata)
  );

  // ----------------------------------------------------------------------------
  // Line slots
  // ----------------------------------------------------------------------------
  // Each word is written to its column of the line RAM in the slot of the line
  // being built, and the queue takes the slot and line index with the last
  // word. The issue rule keeps a queued line out of the slot being built, and
  // the slot at the queue head is read in the cycle of the take, so the data
  // follows one cycle after it.
  reg  [SlotW-1:0] build_slot_reg;
  wire             line_push = write_valid_reg && (write_word_reg[1:0] == 2'd3);
  wire             line_take = m_line_valid && m_line_ready;
  wire [ OutW-1:0] out_head;
  wire [SlotW-1:0] read_slot = out_head[OutW-1-:SlotW];

  always @(posedge clk) begin
    if (!rst_n) begin
      build_slot_reg <= {SlotW{1'b0}};
    end else if (line_push) begin
      build_slot_reg <= (build_slot_reg == OutDepth[SlotW-1:0] - 1'b1) ? {SlotW{1'b0}} :
          build_slot_reg + 1'b1;
    end
  end

  genvar column;
  generate
    for (column = 0; column < LineWords; column = column + 1) begin : g_column
      localparam [1:0] Column = column;

      hic_ram_1r1w #(
          .WIDTH     (WordW),
          .DEPTH     (OutDepth),
          .FLOP_LIMIT(LineFlops)
      ) u_line_data (
          .clk  (clk),
          .wen  (write_valid_reg && (write_word_reg[1:0] == Column)),
          .waddr(build_slot_reg),
          .wdata(write_data),
          .ren  (line_take),
          .raddr(read_slot),
          .rdata(m_line_data[column*WordW+:WordW])
      );
    end
  endgenerate

  hic_fifo #(
      .WIDTH(OutW),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (line_push),
      .push_data({build_slot_reg, write_word_reg[7:2]}),
      .full     (out_full),
      .pop      (line_take),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign m_line_valid = !out_empty;
  assign m_line_index = out_head[`HIC_LINE_IN_PAGE_W-1:0];

  assign idle = !match_busy_reg && !head_valid_reg && rec_empty && !data_valid_reg && !write_valid_reg && out_empty;

endmodule
