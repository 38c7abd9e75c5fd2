// ============================================================================
// hic_secded_enc.v : (64,57) SECDED encoder
// ============================================================================

module hic_secded_enc (
    input  wire [56:0] data,
    output wire [63:0] codeword
);

  localparam integer CheckBits = 6;
  localparam integer CodeBits = 64;

  wire [CodeBits-1:0] spread;
  wire [CheckBits-1:0] check;
  wire [CodeBits-1:1] hamming_word;

  // data into non-power-of-two positions
  assign spread = {
    data[56:26], 1'b0, data[25:11], 1'b0, data[10:4], 1'b0, data[3:1], 1'b0, data[0], 3'b000
  };

  // hamming check bits
  hic_secded_check u_check (
      .word (spread),
      .check(check)
  );

  assign hamming_word = {
    spread[63:33],
    check[5],
    spread[31:17],
    check[4],
    spread[15:9],
    check[3],
    spread[7:5],
    check[2],
    spread[3],
    check[1],
    check[0]
  };

  // overall parity
  assign codeword = {hamming_word, ^hamming_word};

endmodule
