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
  default disable iff (!rst_n);

  // At most one grant, only to a requester, and one whenever any requests.
  // One assertion holds all three to keep the assertion count per arbiter low.
  grant_rules :
  assert property ($onehot0(grant) && (grant & ~req) == '0 && (req == '0 || grant != '0))
  else $error("arbiter grant %b for requests %b", grant, req);

endmodule

bind hic_rr_arb hic_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .grant(grant)
);
