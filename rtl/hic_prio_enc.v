// ============================================================================
// hic_prio_enc.v : lowest set bit, one-hot and binary index
// ============================================================================

module hic_prio_enc #(
    parameter integer N       = 4,
    parameter integer W       = 2,
    parameter integer ONE_HOT = 0
) (
    input  wire [N-1:0] in,
    output wire         found,
    output wire [W-1:0] index
);

  // ----------------------------------------------------------------------------
  // Lowest set bit
  // ----------------------------------------------------------------------------
  wire [N-1:0] grant;

  generate
    if (ONE_HOT != 0) begin : g_one_hot
      // The caller guarantees at most one bit set, so the input is the grant.
      assign grant = in;
    end else begin : g_search
      wire [N-1:0] prefix;

      hic_prefix_or #(
          .N(N)
      ) u_prefix (
          .in (in),
          .out(prefix)
      );

      assign grant = prefix & ~(prefix << 1);
    end
  endgenerate

  assign found = |in;

  // ----------------------------------------------------------------------------
  // Binary index
  // ----------------------------------------------------------------------------
  // Each index bit is an OR over the grant bits whose position has it set.
  genvar bit_index;
  genvar position;
  generate
    for (bit_index = 0; bit_index < W; bit_index = bit_index + 1) begin : g_index
      wire [N-1:0] members;
      for (position = 0; position < N; position = position + 1) begin : g_member
        assign members[position] = (((position >> bit_index) % 2) == 1) ? grant[position] : 1'b0;
      end
      assign index[bit_index] = |members;
    end
  endgenerate

endmodule
