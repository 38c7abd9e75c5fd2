// ============================================================================
// hic_mig_copy_task_chk.sv : copier task table port checks
// ============================================================================

module hic_mig_copy_task_chk #(
    parameter integer TASK_W = 6
) (
    input wire              clk,
    input wire              rst_n,
    input wire              ts_start,
    input wire [TASK_W-1:0] ts_task,
    input wire              ev_read,
    input wire [TASK_W-1:0] ev_task,
    input wire              ev_active
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The page macro returns unknown data for a read of the row written in the
  // same cycle, and an error record always names a running task.
  page_rows_apart :
  assert property (ts_start && ev_read |-> ts_task != ev_task);

  error_task_active :
  assert property (ev_read |-> ev_active);

endmodule

bind hic_mig_copy_task hic_mig_copy_task_chk #(
    .TASK_W(TASK_W)
) u_hic_mig_copy_task_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ts_start (ts_start),
    .ts_task  (ts_task),
    .ev_read  (err_events != 3'd0),
    .ev_task  (ev_task),
    .ev_active(t_active[ev_task])
);
