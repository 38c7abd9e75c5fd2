// ============================================================================
// hic_mig_copy_chk.sv : copier read retry stage checks
// ============================================================================

module hic_mig_copy_chk #(
    parameter integer SLOT_W = 6
) (
    input wire              clk,
    input wire              rst_n,
    input wire              rs_valid,
    input wire              rs_push,
    input wire [SLOT_W-1:0] rs_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // retry stage
  retry_stage_holds :
  assert property (rs_valid && !rs_push |=> rs_valid && $stable(rs_slot));

endmodule

bind hic_mig_copy hic_mig_copy_chk #(
    .SLOT_W($clog2(SLOTS))
) u_hic_mig_copy_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .rs_valid(rs_valid_reg),
    .rs_push (rs_push),
    .rs_slot (rs_slot_reg)
);
