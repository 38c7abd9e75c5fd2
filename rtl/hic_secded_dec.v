// ============================================================================
// hic_secded_dec.v : (64,57) SECDED decoder and corrector
// ============================================================================

module hic_secded_dec (
    input  wire [63:0] codeword,
    output reg  [56:0] data,
    output reg  [ 6:0] syndrome,
    output reg         single_error,
    output reg         double_error
);

  localparam integer CheckBits = 6;
  localparam integer CodeBits = 64;

  integer        position;
  integer        data_bit;
  integer        check;

  reg     [63:0] corrected;
  reg     [ 5:0] hamming;
  reg            parity;

  always @* begin
    // syndrome
    hamming = {CheckBits{1'b0}};
    for (check = 0; check < CheckBits; check = check + 1) begin
      for (position = 1; position < CodeBits; position = position + 1) begin
        if ((position & (1 << check)) != 0) begin
          hamming[check] = hamming[check] ^ codeword[position];
        end
      end
    end
    parity = ^codeword;
    syndrome = {parity, hamming};

    // classify
    single_error = parity;
    double_error = !parity && (hamming != {CheckBits{1'b0}});

    // flip the failing position
    corrected = codeword;
    for (position = 1; position < CodeBits; position = position + 1) begin
      if (parity && hamming == position[CheckBits-1:0]) begin
        corrected[position] = ~codeword[position];
      end
    end

    // extract data
    data = 57'd0;
    data_bit = 0;
    for (position = 1; position < CodeBits; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        data[data_bit] = corrected[position];
        data_bit = data_bit + 1;
      end
    end
  end

endmodule
