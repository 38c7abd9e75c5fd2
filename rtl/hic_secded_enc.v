// ============================================================================
// hic_secded_enc.v : (64,57) SECDED encoder
// ============================================================================

module hic_secded_enc (
    input  wire [56:0] data,
    output wire [63:0] codeword
);

  localparam integer CheckBits = 6;
  localparam integer CodeBits = 64;

  // positions covered by each check bit
  localparam [CodeBits-1:0] Cover0 = 64'hAAAA_AAAA_AAAA_AAAA;
  localparam [CodeBits-1:0] Cover1 = 64'hCCCC_CCCC_CCCC_CCCC;
  localparam [CodeBits-1:0] Cover2 = 64'hF0F0_F0F0_F0F0_F0F0;
  localparam [CodeBits-1:0] Cover3 = 64'hFF00_FF00_FF00_FF00;
  localparam [CodeBits-1:0] Cover4 = 64'hFFFF_0000_FFFF_0000;
  localparam [CodeBits-1:0] Cover5 = 64'hFFFF_FFFF_0000_0000;

  wire [CodeBits-1:0] spread;
  wire [CheckBits-1:0] check;
  wire [CodeBits-1:1] hamming_word;

  // data into non-power-of-two positions
  assign spread = {
    data[56:26], 1'b0, data[25:11], 1'b0, data[10:4], 1'b0, data[3:1], 1'b0, data[0], 3'b000
  };

  // hamming check bits
  assign check[0] = ^(spread & Cover0);
  assign check[1] = ^(spread & Cover1);
  assign check[2] = ^(spread & Cover2);
  assign check[3] = ^(spread & Cover3);
  assign check[4] = ^(spread & Cover4);
  assign check[5] = ^(spread & Cover5);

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
