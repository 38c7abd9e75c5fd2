// ============================================================================
// hic_reset.v : reset gate of one unit
// ============================================================================

module hic_reset (
    input  wire clk,
    input  wire rst_n,
    output wire unit_rst_n
);

  reg released_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      released_reg <= 1'b0;
    end else begin
      released_reg <= 1'b1;
    end
  end

  // Reset is entered with rst_n and released from the register a cycle
  // later. The register alone would leave the unit running on its power-up
  // state at the first clock edge.
  assign unit_rst_n = rst_n && released_reg;

endmodule
