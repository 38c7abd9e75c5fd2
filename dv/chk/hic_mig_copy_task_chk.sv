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
    input wire              ev_active,
    input wire              xj_load,
    input wire              xj_background_asks,
    input wire              xj_background_offer,
    input wire              xo_valid,
    input wire              xo_live,
    input wire              xo_in_order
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

  // Decompressor job starts give the background group one load in four
  // while it asks, so it never sees more than three urgent loads in a row.
  reg [2:0] urgent_run;
  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_run <= 3'd0;
    end else if (xj_load) begin
      urgent_run <= (xj_background_asks && !xj_background_offer) ? urgent_run + 3'd1 : 3'd0;
    end
  end

  background_start_turn :
  assert property (urgent_run <= 3'd3);

  cover property (xj_load && xj_background_offer && urgent_run == 3'd3);

  // The drop and trigger answers take a live task's next line from its
  // output count, which holds only while each job gives its lines in order
  // from line 0.
  output_line_in_order :
  assert property (xo_valid && xo_live |-> xo_in_order);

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
    .ev_active(t_active[ev_task]),
    .xj_load  (xj_load),
    .xj_background_asks(|(xj_want & ~t_urgent)),
    .xj_background_offer(xj_background_offer),
    .xo_valid (xo_valid),
    .xo_live  (xo_live),
    .xo_in_order({1'b0, xo_line} == t_out_count[xo_job])
);
