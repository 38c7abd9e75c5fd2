// ============================================================================
// hic_mig_copy_write_chk.sv : copier write tag checks
// ============================================================================

module hic_mig_copy_write_chk #(
    parameter integer SLOTS  = 64,
    parameter integer SLOT_W = $clog2(SLOTS)
) (
    input wire              clk,
    input wire              rst_n,
    input wire [ SLOTS-1:0] wt_busy,
    input wire              wf_from_queue,
    input wire              any_tag,
    input wire [SLOT_W-1:0] free_tag,
    input wire              wb_final,
    input wire [SLOT_W-1:0] wb_tag,
    input wire              wf_from_retry,
    input wire [SLOT_W-1:0] wr_head,
    input wire              wf_first,
    input wire [SLOT_W-1:0] wf_tag_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // tag ownership
  tag_take_free :
  assert property (wf_from_queue |-> any_tag && !wt_busy[free_tag]);

  tag_response_busy :
  assert property (wb_final |-> wt_busy[wb_tag]);

  retry_tag_busy :
  assert property (wf_from_retry |-> wt_busy[wr_head]);

  tag_rows_apart :
  assert property (wf_from_retry && wf_first |-> wr_head != wf_tag_reg);

endmodule

bind hic_mig_copy_write hic_mig_copy_write_chk #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_hic_mig_copy_write_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .wt_busy      (wt_busy),
    .wf_from_queue(wf_from_queue),
    .any_tag      (any_tag),
    .free_tag     (free_tag),
    .wb_final     (wb_ok || wb_fail),
    .wb_tag       (wb_tag),
    .wf_from_retry(wf_from_retry),
    .wr_head      (wr_head),
    .wf_first     (wf_first),
    .wf_tag_reg   (wf_tag_reg)
);
