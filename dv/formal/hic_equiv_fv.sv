// ============================================================================
// hic_equiv_fv.sv : qualified signals for mutant equivalence proofs
// ============================================================================

`include "hic_defs.vh"

// A value that is only read while its qualifier is asserted. The proof
// compares the qualified copy, and the raw value is left out of the match.
module hic_equiv_qualify #(
    parameter integer WIDTH = 1
) (
    input  wire             qualifier,
    input  wire [WIDTH-1:0] value,
    output wire [WIDTH-1:0] qualified
);

  assign qualified = qualifier ? value : {WIDTH{1'b0}};

endmodule

// ----------------------------------------------------------------------------
// M24: sweep pointers of hic_heat
// ----------------------------------------------------------------------------
// The pointers are compared while the sweep is armed, and the sweep address
// while a sweep read is offered.
`ifdef HIC_EQUIV_M24
bind hic_heat hic_equiv_qualify #(
    .WIDTH(`HIC_PAGE_W - 1)
) u_equiv_pair (
    .qualifier(armed_reg),
    .value    (pair_reg),
    .qualified()
);

bind hic_heat hic_equiv_qualify #(
    .WIDTH(`HIC_LINE_W)
) u_equiv_line (
    .qualifier(armed_reg),
    .value    (sw_addr_reg),
    .qualified()
);

bind hic_heat hic_equiv_qualify #(
    .WIDTH(`HIC_LINE_W)
) u_equiv_addr (
    .qualifier(sw_valid),
    .value    (sw_addr),
    .qualified()
);
`endif

// ----------------------------------------------------------------------------
// M29: walker flag of the allocation request of hic_mig_ctx
// ----------------------------------------------------------------------------
`ifdef HIC_EQUIV_M29
bind hic_mig_ctx hic_equiv_qualify #(
    .WIDTH(1)
) u_equiv_walker (
    .qualifier(aq_valid),
    .value    (aq_walker),
    .qualified()
);
`endif
