// ============================================================================
// hic_rr_arb_chk.sv : round-robin grant checks
// ============================================================================

module hic_rr_arb_chk #(
    parameter integer N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire [N-1:0] grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); grant_one_hot :
  assert property ($onehot0(grant));
  grant_requested :
  assert property ((grant & ~req) == '0);
  grant_when_asked :
  assert property (|req |-> |grant);

endmodule

bind hic_rr_arb hic_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .grant(grant)
);
