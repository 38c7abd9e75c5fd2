// ============================================================================
// hic_rr_arb.v : round-robin arbiter with one-hot grant
// ============================================================================

module hic_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // mask_reg has ones above the last grant
  reg  [N-1:0] mask_reg;

  wire [N-1:0] masked_req = req & mask_reg;
  wire [N-1:0] masked_prefix;
  wire [N-1:0] plain_prefix;
  wire [N-1:0] granted_prefix;

  // The lowest request is found with log-depth prefix ORs, because a borrow
  // chain across a wide request vector does not fit the clock.
  hic_prefix_or #(
      .N(N)
  ) u_masked_prefix (
      .in (masked_req),
      .out(masked_prefix)
  );

  hic_prefix_or #(
      .N(N)
  ) u_plain_prefix (
      .in (req),
      .out(plain_prefix)
  );

  wire [N-1:0] masked_grant = masked_prefix & ~(masked_prefix << 1);
  wire [N-1:0] plain_grant = plain_prefix & ~(plain_prefix << 1);
  wire [N-1:0] grant_next = (|masked_req) ? masked_grant : plain_grant;

  // The prefix of a one-hot grant equals the prefix it was taken from.
  assign granted_prefix = (|masked_req) ? masked_prefix : plain_prefix;

  assign grant = grant_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && |req) begin
      mask_reg <= granted_prefix & ~grant_next;
    end
  end

endmodule
