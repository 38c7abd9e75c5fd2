// ============================================================================
// hic_secded_check.v : (64,57) SECDED Hamming check bits
// ============================================================================

module hic_secded_check (
    input  wire [63:0] word,
    output wire [ 5:0] check
);

  localparam integer CodeBits = 64;

  // positions covered by each check bit
  localparam [CodeBits-1:0] Cover0 = 64'hAAAA_AAAA_AAAA_AAAA;
  localparam [CodeBits-1:0] Cover1 = 64'hCCCC_CCCC_CCCC_CCCC;
  localparam [CodeBits-1:0] Cover2 = 64'hF0F0_F0F0_F0F0_F0F0;
  localparam [CodeBits-1:0] Cover3 = 64'hFF00_FF00_FF00_FF00;
  localparam [CodeBits-1:0] Cover4 = 64'hFFFF_0000_FFFF_0000;
  localparam [CodeBits-1:0] Cover5 = 64'hFFFF_FFFF_0000_0000;

  assign check[0] = ^(word & Cover0);
  assign check[1] = ^(word & Cover1);
  assign check[2] = ^(word & Cover2);
  assign check[3] = ^(word & Cover3);
  assign check[4] = ^(word & Cover4);
  assign check[5] = ^(word & Cover5);

endmodule
