// ============================================================================
// hic_secded_dec.v : (64,57) SECDED decoder and corrector
// ============================================================================

module hic_secded_dec (
    input  wire [63:0] codeword,
    output wire [56:0] data,
    output wire [ 6:0] syndrome,
    output wire        single_error,
    output wire        double_error
);

  localparam integer CheckBits = 6;
  localparam integer CodeBits = 64;

  wire [CheckBits-1:0] hamming;
  wire                 parity;
  localparam integer DataBits = 57;

  // codeword position of a data bit, skipping the power-of-two positions
  function automatic integer data_position(input integer index);
    integer position;
    integer count;
    begin
      count = 0;
      data_position = 0;
      for (position = 1; position < CodeBits; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == index) data_position = position;
          count = count + 1;
        end
      end
    end
  endfunction

  // syndrome
  hic_secded_check u_check (
      .word (codeword),
      .check(hamming)
  );

  assign parity = ^codeword;
  assign syndrome = {parity, hamming};

  // classify
  assign single_error = parity;
  assign double_error = !parity && (hamming != {CheckBits{1'b0}});

  // extract data, flipping the failing position
  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DataBits; data_bit = data_bit + 1) begin : g_data
      localparam integer Position = data_position(data_bit);
      assign data[data_bit] = codeword[Position] ^ (parity && (hamming == Position[CheckBits-1:0]));
    end
  endgenerate

endmodule
