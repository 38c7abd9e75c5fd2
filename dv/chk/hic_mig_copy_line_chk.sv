// ============================================================================
// hic_mig_copy_line_chk.sv : copier slot ownership and buffer port checks
// ============================================================================

module hic_mig_copy_line_chk #(
    parameter integer SLOTS  = 64,
    parameter integer SLOT_W = $clog2(SLOTS)
) (
    input wire              clk,
    input wire              rst_n,
    input wire [ SLOTS-1:0] s_busy,
    input wire [ SLOTS-1:0] s_demote,
    input wire [ SLOTS-1:0] slot_alloc,
    input wire [ SLOTS-1:0] slot_free,
    input wire [       2:0] freed,
    input wire              alloc,
    input wire              any_free,
    input wire [  SLOT_W:0] free_count,
    input wire              buf_wen,
    input wire [SLOT_W-1:0] buf_waddr,
    input wire              buf_ren,
    input wire [SLOT_W-1:0] buf_raddr,
    input wire              ag_valid,
    input wire [SLOT_W-1:0] ag_slot,
    input wire              retry_read,
    input wire [SLOT_W-1:0] retry_slot,
    input wire              mq_head_write,
    input wire [SLOT_W-1:0] mq_head,
    input wire              wf_from_queue,
    input wire [SLOT_W-1:0] wq_head
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Slot ownership
  // ----------------------------------------------------------------------------
  free_count_running :
  assert property (32'(free_count) == SLOTS - $countones(s_busy));

  alloc_has_free :
  assert property (alloc |-> any_free);

  free_only_busy :
  assert property ((slot_free & ~s_busy) == '0);

  alloc_free_apart :
  assert property ((slot_alloc & slot_free) == '0);

  free_events_apart :
  assert property ($countones(slot_free) == 32'(freed));

  // ----------------------------------------------------------------------------
  // Register file ports
  // ----------------------------------------------------------------------------
  // The macros return unknown data for a read of the row written in the same
  // cycle, so no port may meet its writer on one slot.
  buffer_rows_apart :
  assert property (buf_wen && buf_ren |-> buf_waddr != buf_raddr);

  source_rows_apart :
  assert property (ag_valid && retry_read |-> ag_slot != retry_slot);

  destination_rows_apart :
  assert property (ag_valid && wf_from_queue |-> ag_slot != wq_head);

  demote_rows_apart :
  assert property (mq_head_write && wf_from_queue |-> mq_head != wq_head);

  generator_slot_busy :
  assert property (ag_valid |-> s_busy[ag_slot] && !s_demote[ag_slot]);

  demote_slot_busy :
  assert property (mq_head_write |-> s_busy[mq_head] && s_demote[mq_head]);

  write_slot_busy :
  assert property (wf_from_queue |-> s_busy[wq_head]);

endmodule

bind hic_mig_copy_line hic_mig_copy_line_chk #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_hic_mig_copy_line_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_busy       (s_busy),
    .s_demote     (s_demote),
    .slot_alloc   (slot_alloc),
    .slot_free    (slot_free),
    .freed        (freed),
    .alloc        (alloc),
    .any_free     (any_free),
    .free_count   (free_count),
    .buf_wen      (buf_wen),
    .buf_waddr    (buf_waddr),
    .buf_ren      (buf_ren),
    .buf_raddr    (buf_raddr),
    .ag_valid     (ag_valid),
    .ag_slot      (ag_slot),
    .retry_read   (retry_read),
    .retry_slot   (retry_slot),
    .mq_head_write(mq_head_write),
    .mq_head      (mq_head),
    .wf_from_queue(wf_from_queue),
    .wq_head      (wq_head)
);
