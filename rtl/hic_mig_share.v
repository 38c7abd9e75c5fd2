// ============================================================================
// hic_mig_share.v : demand and background shares of migration grants
// ============================================================================

module hic_mig_share #(
    parameter integer N = 64
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] want,
    input  wire [N-1:0] demand,
    input  wire         advance,
    output wire [N-1:0] req
);

  localparam integer TurnW = 2;
  localparam [TurnW-1:0] TurnBackground = 2'd3;

  // ----------------------------------------------------------------------------
  // Groups
  // ----------------------------------------------------------------------------
  wire [N-1:0] want_demand = want & demand;
  wire [N-1:0] want_background = want & ~demand;
  wire any_demand = |want_demand;
  wire any_background = |want_background;

  // ----------------------------------------------------------------------------
  // Turn of four contended grants
  // ----------------------------------------------------------------------------
  // The turn moves only on a grant made while both groups ask, so background
  // work gets one grant in every four it contends for and never waits longer.
  reg [TurnW-1:0] turn_reg;
  wire background_turn = (turn_reg == TurnBackground);

  assign req = !any_demand ? want_background :
      (background_turn && any_background) ? want_background : want_demand;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= {TurnW{1'b0}};
    end else if (advance && any_demand && any_background) begin
      turn_reg <= turn_reg + {{(TurnW - 1) {1'b0}}, 1'b1};
    end
  end

endmodule
