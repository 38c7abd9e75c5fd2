// ============================================================================
// hic_secded_enc.v : (64,57) SECDED encoder
// ============================================================================

module hic_secded_enc (
    input  wire [56:0] data,
    output reg  [63:0] codeword
);

  localparam integer CheckBits = 6;
  localparam integer CodeBits = 64;

  integer position;
  integer data_bit;
  integer check;

  always @* begin
    codeword = {CodeBits{1'b0}};

    // data into non-power-of-two positions
    data_bit = 0;
    for (position = 1; position < CodeBits; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        codeword[position] = data[data_bit];
        data_bit = data_bit + 1;
      end
    end

    // hamming check bits
    for (check = 0; check < CheckBits; check = check + 1) begin
      for (position = 1; position < CodeBits; position = position + 1) begin
        if ((position & (1 << check)) != 0 && position != (1 << check)) begin
          codeword[1<<check] = codeword[1<<check] ^ codeword[position];
        end
      end
    end

    // overall parity
    codeword[0] = ^codeword[CodeBits-1:1];
  end

endmodule
