// ============================================================================
// hic_comp_hash.v : compressor hash pass and candidate search
// ============================================================================

module hic_comp_hash #(
    parameter integer TAG_W = 10
) (
    input wire clk,
    input wire rst_n,

    // job control
    input wire       s_abort,
    input wire       s_clear_valid,
    input wire [8:0] s_clear_row,

    // page words in order
    input wire        s_word_valid,
    input wire [ 8:0] s_word_index,
    input wire [63:0] s_word_data,

    // candidate row of one group
    output wire         m_cand_valid,
    output wire [  8:0] m_cand_row,
    output wire [127:0] m_cand_data,
    output wire         m_done
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Lanes = 8;
  localparam integer Banks = 8;
  localparam integer GroupW = 9;
  localparam integer PosW = 12;
  localparam integer HashW = 12;
  localparam integer RowW = 9;
  localparam integer WordW = 32;
  localparam integer BytesW = 64;
  localparam integer EntryW = TAG_W + PosW + BytesW;
  localparam integer GroupBytesW = (Lanes + 7) * 8;
  localparam integer CodeW = 3;
  localparam integer CandW = 1 + CodeW + PosW;
  localparam [CodeW-1:0] CodeLong = 3'd4;
  localparam [PosW-1:0] ClipPos = 12'd4092;
  localparam [GroupW-1:0] LastGroup = 9'd510;
  localparam [2:0] LastLane = 3'd4;
  localparam [15:0] MultiplierLow = 16'h79B1;
  localparam [15:0] MultiplierHigh = 16'h9E37;

  integer             mul_lane;
  integer             write_bank;
  integer             product_lane;
  integer             hash_lane;
  integer             select_lane;
  integer             other;
  integer             select_bank;
  integer             look_lane;
  integer             look_bank;
  integer             check_bank;
  integer             check_lane;
  integer             code_byte;

  // --------------------------------------------------------------------------
  // Job tags and row scrub
  // --------------------------------------------------------------------------
  // Every job has its own tag, so entries of other jobs never match. Word 0
  // of a job forms no group, and its slot in the pipeline rewrites one row of
  // every bank with the previous tag. Each row is thus rewritten once in 512
  // jobs, and a tag repeats only after 1,024, so no entry outlives its tag.
  reg     [TAG_W-1:0] tag_reg;
  reg     [ RowW-1:0] scrub_row_reg;
  wire                scrub = s_word_valid && (s_word_index == 9'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_reg       <= {TAG_W{1'b0}};
      scrub_row_reg <= {RowW{1'b0}};
    end else if (scrub) begin
      tag_reg       <= tag_reg + 1'b1;
      scrub_row_reg <= scrub_row_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Group words
  // --------------------------------------------------------------------------
  // Group g is hashed when word g+1 arrives, because its last positions read
  // the first three bytes of the next word.
  reg [63:0] previous_word_reg;
  wire [127:0] group_bytes = {s_word_data, previous_word_reg};
  wire group_valid = s_word_valid && (s_word_index != 9'd0);
  wire [GroupW-1:0] group_index = s_word_index - 9'd1;

  always @(posedge clk) begin
    if (s_word_valid) begin
      previous_word_reg <= s_word_data;
    end
  end

  // --------------------------------------------------------------------------
  // Multiply, first stage
  // --------------------------------------------------------------------------
  reg                   mul1_valid_reg;
  reg                   mul1_scrub_reg;
  reg [      TAG_W-1:0] mul1_tag_reg;
  reg [       RowW-1:0] mul1_scrub_row_reg;
  reg [     GroupW-1:0] mul1_group_reg;
  reg [      Lanes-1:0] mul1_active_reg;
  reg [GroupBytesW-1:0] mul1_bytes_reg;
  reg [           31:0] mul1_low_reg       [0:Lanes-1];
  reg [           15:0] mul1_cross_reg     [0:Lanes-1];
  reg [           15:0] mul1_side_reg      [0:Lanes-1];

  // A scrub is not dropped by an abort, because the tag has already moved on
  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      mul1_valid_reg <= 1'b0;
    end else begin
      mul1_valid_reg <= group_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mul1_scrub_reg <= 1'b0;
    end else begin
      mul1_scrub_reg <= scrub;
    end
  end

  always @(posedge clk) begin
    if (scrub || group_valid) begin
      mul1_tag_reg       <= tag_reg;
      mul1_scrub_row_reg <= scrub_row_reg;
    end
  end

  always @(posedge clk) begin
    if (group_valid) begin
      mul1_group_reg <= group_index;
      mul1_bytes_reg <= group_bytes[GroupBytesW-1:0];
      for (mul_lane = 0; mul_lane < Lanes; mul_lane = mul_lane + 1) begin
        mul1_active_reg[mul_lane] <= (group_index < LastGroup) ||
            ((group_index == LastGroup) && (mul_lane[2:0] <= LastLane));
        mul1_low_reg[mul_lane] <= group_bytes[mul_lane*8+:16] * MultiplierLow;
        mul1_cross_reg[mul_lane] <= group_bytes[mul_lane*8+:16] * MultiplierHigh;
        mul1_side_reg[mul_lane] <= group_bytes[mul_lane*8+16+:16] * MultiplierLow;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Multiply, second stage
  // --------------------------------------------------------------------------
  reg                   mul2_valid_reg;
  reg                   mul2_scrub_reg;
  reg [      TAG_W-1:0] mul2_tag_reg;
  reg [       RowW-1:0] mul2_scrub_row_reg;
  reg [     GroupW-1:0] mul2_group_reg;
  reg [      Lanes-1:0] mul2_active_reg;
  reg [GroupBytesW-1:0] mul2_bytes_reg;
  reg [      HashW-1:0] mul2_hash_reg      [0:Lanes-1];

  reg [           15:0] product_high       [0:Lanes-1];

  // upper half of the 32-bit product, formed only for a valid group
  always @(*) begin
    for (product_lane = 0; product_lane < Lanes; product_lane = product_lane + 1) begin
      product_high[product_lane] = 16'd0;
      if (mul1_valid_reg) begin
        product_high[product_lane] = mul1_low_reg[product_lane][31:16] +
            mul1_cross_reg[product_lane] + mul1_side_reg[product_lane];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      mul2_valid_reg <= 1'b0;
    end else begin
      mul2_valid_reg <= mul1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mul2_scrub_reg <= 1'b0;
    end else begin
      mul2_scrub_reg <= mul1_scrub_reg;
    end
  end

  always @(posedge clk) begin
    if (mul1_scrub_reg || mul1_valid_reg) begin
      mul2_tag_reg       <= mul1_tag_reg;
      mul2_scrub_row_reg <= mul1_scrub_row_reg;
    end
  end

  always @(posedge clk) begin
    if (mul1_valid_reg) begin
      mul2_group_reg  <= mul1_group_reg;
      mul2_bytes_reg  <= mul1_bytes_reg;
      mul2_active_reg <= mul1_active_reg;
      for (hash_lane = 0; hash_lane < Lanes; hash_lane = hash_lane + 1) begin
        mul2_hash_reg[hash_lane] <= product_high[hash_lane][15:16-HashW];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bank selection
  // --------------------------------------------------------------------------
  // Entries hold the position plus 8, the address of the first extension
  // read, so no adder sits between match selection and the history read.
  // They also hold the eight bytes from the position, so a match of up to
  // 7 bytes is measured here and the parse needs no history read for it.
  // Each bank serves the highest lane of the group that maps to it, and the
  // lower lanes on that bank are neither looked up nor inserted.
  reg [ Lanes-1:0] kept;
  reg [       2:0] lane_bank    [0:Lanes-1];
  reg [ Banks-1:0] bank_used;
  reg [  RowW-1:0] bank_row     [0:Banks-1];
  reg [BytesW-1:0] bank_word    [0:Banks-1];
  reg [  PosW-1:0] bank_next_pos[0:Banks-1];

  // An idle stage selects nothing, so the lanes are not decoded
  always @(*) begin
    other = 0;
    for (select_lane = 0; select_lane < Lanes; select_lane = select_lane + 1) begin
      lane_bank[select_lane] = 3'd0;
      kept[select_lane] = 1'b0;
    end
    for (select_bank = 0; select_bank < Banks; select_bank = select_bank + 1) begin
      bank_used[select_bank] = 1'b0;
      bank_row[select_bank] = {RowW{1'b0}};
      bank_word[select_bank] = {BytesW{1'b0}};
      bank_next_pos[select_bank] = {PosW{1'b0}};
    end

    if (mul2_valid_reg) begin
      for (select_lane = 0; select_lane < Lanes; select_lane = select_lane + 1) begin
        lane_bank[select_lane] = mul2_hash_reg[select_lane][2:0];
        kept[select_lane] = mul2_active_reg[select_lane];
        for (other = select_lane + 1; other < Lanes; other = other + 1) begin
          if (mul2_active_reg[other] &&
              (mul2_hash_reg[other][2:0] == mul2_hash_reg[select_lane][2:0])) begin
            kept[select_lane] = 1'b0;
          end
        end
      end
      for (select_bank = 0; select_bank < Banks; select_bank = select_bank + 1) begin
        for (select_lane = 0; select_lane < Lanes; select_lane = select_lane + 1) begin
          if (kept[select_lane] && (lane_bank[select_lane] == select_bank[2:0])) begin
            bank_used[select_bank] = 1'b1;
            bank_row[select_bank] = mul2_hash_reg[select_lane][HashW-1:3];
            bank_word[select_bank] = mul2_bytes_reg[select_lane*8+:BytesW];
            bank_next_pos[select_bank] = {mul2_group_reg, select_lane[2:0]} + 12'd8;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lookup stage
  // --------------------------------------------------------------------------
  reg               look_valid_reg;
  reg               look_scrub_reg;
  reg  [ TAG_W-1:0] look_tag_reg;
  reg  [  RowW-1:0] look_scrub_row_reg;
  reg  [GroupW-1:0] look_group_reg;
  reg  [ Lanes-1:0] look_kept_reg;
  reg  [       2:0] look_lane_bank_reg                                     [0:Lanes-1];
  reg  [ Banks-1:0] look_used_reg;
  reg  [  RowW-1:0] look_row_reg                                           [0:Banks-1];
  reg  [BytesW-1:0] look_word_reg                                          [0:Banks-1];
  reg  [  PosW-1:0] look_next_pos_reg                                      [0:Banks-1];
  reg  [ Banks-1:0] look_forward_reg;
  reg  [EntryW-1:0] look_forward_data_reg                                  [0:Banks-1];

  wire [ Banks-1:0] insert_valid = look_used_reg & {Banks{look_valid_reg}};
  wire [EntryW-1:0] insert_data                                            [0:Banks-1];
  wire [EntryW-1:0] read_data                                              [0:Banks-1];
  reg  [ Banks-1:0] write_valid;
  reg  [  RowW-1:0] write_row                                              [0:Banks-1];
  reg  [EntryW-1:0] write_data                                             [0:Banks-1];

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= mul2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      look_scrub_reg <= 1'b0;
    end else begin
      look_scrub_reg <= mul2_scrub_reg;
    end
  end

  always @(posedge clk) begin
    if (mul2_scrub_reg || mul2_valid_reg) begin
      look_tag_reg       <= mul2_tag_reg;
      look_scrub_row_reg <= mul2_scrub_row_reg;
    end
  end

  // A scrub never meets an insert, because it holds a slot with no group
  always @(*) begin
    for (write_bank = 0; write_bank < Banks; write_bank = write_bank + 1) begin
      write_valid[write_bank] = 1'b0;
      write_row[write_bank]   = {RowW{1'b0}};
      write_data[write_bank]  = {EntryW{1'b0}};
      if (look_valid_reg || look_scrub_reg) begin
        write_valid[write_bank] = insert_valid[write_bank] || look_scrub_reg;
        write_row[write_bank] = look_scrub_reg ? look_scrub_row_reg : look_row_reg[write_bank];
        write_data[write_bank] = look_scrub_reg ? {look_tag_reg, {(PosW + BytesW) {1'b0}}} :
            insert_data[write_bank];
      end
    end
  end

  // A read of the row that the stage ahead writes in the same cycle returns
  // undefined data, so the written entry is forwarded instead.
  always @(posedge clk) begin
    if (mul2_valid_reg) begin
      look_group_reg <= mul2_group_reg;
      look_kept_reg  <= kept;
      look_used_reg  <= bank_used;
      for (look_lane = 0; look_lane < Lanes; look_lane = look_lane + 1) begin
        look_lane_bank_reg[look_lane] <= lane_bank[look_lane];
      end
      for (look_bank = 0; look_bank < Banks; look_bank = look_bank + 1) begin
        look_row_reg[look_bank] <= bank_row[look_bank];
        look_word_reg[look_bank] <= bank_word[look_bank];
        look_next_pos_reg[look_bank] <= bank_next_pos[look_bank];
        look_forward_reg[look_bank] <= write_valid[look_bank] && (write_row[look_bank] == bank_row[look_bank]);
        look_forward_data_reg[look_bank] <= write_data[look_bank];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Hash table banks
  // --------------------------------------------------------------------------
  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < Banks; bank_index = bank_index + 1) begin : g_bank
      assign insert_data[bank_index] = {
        look_tag_reg, look_next_pos_reg[bank_index], look_word_reg[bank_index]
      };

      hic_ram_1r1w #(
          .WIDTH(EntryW),
          .DEPTH(512)
      ) u_table (
          .clk  (clk),
          .wen  (write_valid[bank_index] || s_clear_valid),
          .waddr(s_clear_valid ? s_clear_row : write_row[bank_index]),
          .wdata(s_clear_valid ? {EntryW{1'b0}} : write_data[bank_index]),
          .ren  (mul2_valid_reg && bank_used[bank_index]),
          .raddr(bank_row[bank_index]),
          .rdata(read_data[bank_index])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Candidate check
  // --------------------------------------------------------------------------
  // The code is the match length less 4 for a match of 4 to 7 bytes, and
  // CodeLong when the eight bytes all match. Position 4084 may match only
  // 7 bytes, because a match ends by byte 4090.
  reg [     EntryW-1:0] entry;
  reg [      Banks-1:0] bank_hit;
  reg [       PosW-1:0] bank_pos  [0:Banks-1];
  reg [      CodeW-1:0] bank_code [0:Banks-1];
  reg                   code_open;
  reg [CandW*Lanes-1:0] cand_row;

  always @(*) begin
    code_byte = 0;
    check_lane = 0;
    entry    = {EntryW{1'b0}};
    cand_row = {(CandW * Lanes) {1'b0}};
    for (check_bank = 0; check_bank < Banks; check_bank = check_bank + 1) begin
      bank_hit[check_bank]  = 1'b0;
      bank_pos[check_bank]  = {PosW{1'b0}};
      bank_code[check_bank] = {CodeW{1'b0}};
    end
    code_open = 1'b0;

    if (look_valid_reg) begin
      for (check_bank = 0; check_bank < Banks; check_bank = check_bank + 1) begin
        entry = look_forward_reg[check_bank] ? look_forward_data_reg[check_bank] : read_data[check_bank];
        bank_hit[check_bank] = look_used_reg[check_bank] && (entry[EntryW-1-:TAG_W] == look_tag_reg) &&
          (entry[WordW-1:0] == look_word_reg[check_bank][WordW-1:0]);
        bank_pos[check_bank] = entry[BytesW+:PosW];
        bank_code[check_bank] = {CodeW{1'b0}};
        code_open = 1'b1;
        for (code_byte = 4; code_byte < 8; code_byte = code_byte + 1) begin
          if (code_open && (entry[code_byte*8+:8] == look_word_reg[check_bank][code_byte*8+:8])) begin
            bank_code[check_bank] = bank_code[check_bank] + 1'b1;
          end else begin
            code_open = 1'b0;
          end
        end
        if ((bank_code[check_bank] == CodeLong) && (look_next_pos_reg[check_bank] >= ClipPos)) begin
          bank_code[check_bank] = CodeLong - 1'b1;
        end
      end
      for (check_lane = 0; check_lane < Lanes; check_lane = check_lane + 1) begin
        cand_row[check_lane*CandW+:CandW] = {
          look_kept_reg[check_lane] && bank_hit[look_lane_bank_reg[check_lane]],
          bank_code[look_lane_bank_reg[check_lane]],
          bank_pos[look_lane_bank_reg[check_lane]]
        };
      end
    end
  end

  reg                   cand_valid_reg;
  reg [     GroupW-1:0] cand_group_reg;
  reg [CandW*Lanes-1:0] cand_row_reg;

  always @(posedge clk) begin
    if (!rst_n || s_abort) begin
      cand_valid_reg <= 1'b0;
    end else begin
      cand_valid_reg <= look_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (look_valid_reg) begin
      cand_group_reg <= look_group_reg;
      cand_row_reg   <= cand_row;
    end
  end

  assign m_cand_valid = cand_valid_reg;
  assign m_cand_row   = cand_group_reg;
  assign m_cand_data  = cand_row_reg;
  assign m_done       = cand_valid_reg && (cand_group_reg == LastGroup);

endmodule
