// ============================================================================
// hic_comp_code.v : LZ4 field lengths and bytes of one sequence
// ============================================================================

module hic_comp_code (
    input wire        s_last,
    input wire [12:0] s_literal_count,
    input wire [11:0] s_match_length,

    output wire [ 7:0] m_token,
    output wire [ 4:0] m_header,
    output wire [ 7:0] m_literal_tail,
    output wire [ 4:0] m_trailer,
    output wire [ 7:0] m_match_tail,
    output wire [12:0] m_total
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer MaxSteps = 16;
  localparam [12:0] LiteralShort = 13'd15;
  localparam [11:0] MatchShort = 12'd19;

  integer        step;

  // --------------------------------------------------------------------------
  // Length extensions
  // --------------------------------------------------------------------------
  // An extension is k bytes of 255 and one closing byte. The count k is
  // found with constant compares, and the closing byte is the low byte of
  // the excess plus k, because 255 k is -k modulo 256.
  wire    [12:0] literal_excess = s_literal_count - LiteralShort;
  wire    [11:0] match_excess = s_match_length - MatchShort;
  wire           literal_extended = (s_literal_count >= LiteralShort);
  wire           match_extended = !s_last && (s_match_length >= MatchShort);
  reg     [ 4:0] literal_steps;
  reg     [ 4:0] match_steps;

  always @(*) begin
    literal_steps = 5'd0;
    match_steps   = 5'd0;
    for (step = 1; step <= MaxSteps; step = step + 1) begin
      if (literal_excess >= step[12:0] * 13'd255) begin
        literal_steps = step[4:0];
      end
      if (match_excess >= step[11:0] * 12'd255) begin
        match_steps = step[4:0];
      end
    end
  end

  wire [3:0] literal_code = literal_extended ? 4'd15 : s_literal_count[3:0];
  wire [3:0] match_code = s_last ? 4'd0 : (match_extended ? 4'd15 : s_match_length[3:0] - 4'd4);

  assign m_token        = {literal_code, match_code};
  assign m_header       = literal_extended ? 5'd2 + literal_steps : 5'd1;
  assign m_literal_tail = literal_excess[7:0] + {3'd0, literal_steps};
  assign m_trailer      = s_last ? 5'd0 : (match_extended ? 5'd3 + match_steps : 5'd2);
  assign m_match_tail   = match_excess[7:0] + {3'd0, match_steps};
  assign m_total        = {8'd0, m_header} + s_literal_count + {8'd0, m_trailer};

endmodule
