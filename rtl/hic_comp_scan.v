// ============================================================================
// hic_comp_scan.v : first valid lane at or after each lane
// ============================================================================

module hic_comp_scan #(
    parameter integer LANES  = 32,
    parameter integer WIDTH  = 8,
    parameter integer STARTS = 32
) (
    input  wire [       LANES-1:0] s_valid,
    input  wire [ LANES*WIDTH-1:0] s_data,
    output wire [      STARTS-1:0] m_found,
    output wire [STARTS*WIDTH-1:0] m_data
);

  localparam integer Levels = (LANES > 1) ? $clog2(LANES) : 1;

  // Level k holds, for every lane, the first valid lane among the 2^k lanes
  // from it upward, so the result is log-depth in the lane count.
  wire [      LANES-1:0] found_level[0:Levels];
  wire [LANES*WIDTH-1:0] data_level [0:Levels];

  assign found_level[0] = s_valid;
  assign data_level[0]  = s_data;

  genvar stage;
  genvar lane;
  generate
    for (stage = 0; stage < Levels; stage = stage + 1) begin : g_stage
      wire [LANES*WIDTH-1:0] keep;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_keep
        assign keep[lane*WIDTH+:WIDTH] = {WIDTH{found_level[stage][lane]}};
      end

      assign found_level[stage+1] = found_level[stage] | (found_level[stage] >> (1 << stage));
      assign data_level[stage+1] = (data_level[stage] & keep) |
          ((data_level[stage] >> ((1 << stage) * WIDTH)) & ~keep);
    end
  endgenerate

  assign m_found = found_level[Levels][STARTS-1:0];
  assign m_data  = data_level[Levels][STARTS*WIDTH-1:0];

endmodule
