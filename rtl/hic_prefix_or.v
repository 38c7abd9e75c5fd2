// ============================================================================
// hic_prefix_or.v : log-depth prefix OR from bit 0 upward
// ============================================================================

module hic_prefix_or #(
    parameter integer N = 4
) (
    input  wire [N-1:0] in,
    output wire [N-1:0] out
);

  localparam integer Levels = (N > 1) ? $clog2(N) : 1;

  // bit i of the output is the OR of input bits i down to 0
  wire [N-1:0] level[0:Levels];

  assign level[0] = in;

  genvar stage;
  generate
    for (stage = 0; stage < Levels; stage = stage + 1) begin : g_stage
      assign level[stage+1] = level[stage] | (level[stage] << (1 << stage));
    end
  endgenerate

  assign out = level[Levels];

endmodule
