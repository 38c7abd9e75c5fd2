// ============================================================================
// hic_decomp_chk.sv : decompressor handshake and job order checks
// ============================================================================

`include "hic_defs.vh"

module hic_decomp_chk #(
    parameter integer ENGINES = 4,
    parameter integer JOB_W   = `HIC_JOB_W
) (
    input wire clk,
    input wire rst_n,

    input wire                        xj_valid,
    input wire                        xj_ready,
    input wire [      JOB_W-1:0] xj_job,
    input wire [`HIC_BLOCK_LEN_W-1:0] xj_length,
    input wire                        xj_demand,

    input wire                   xi_valid,
    input wire                   xi_ready,
    input wire [ JOB_W-1:0] xi_job,
    input wire [`HIC_DATA_W-1:0] xi_data,

    input wire                           xo_valid,
    input wire                           xo_ready,
    input wire [         JOB_W-1:0] xo_job,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] xo_line,
    input wire [        `HIC_DATA_W-1:0] xo_data,

    input wire                  xs_valid,
    input wire [JOB_W-1:0] xs_job,
    input wire                  xs_ok,
    input wire [`HIC_MAL_W-1:0] xs_reason,

    input wire [ENGINES-1:0] busy_reg,
    input wire [ENGINES-1:0] start,
    input wire               in_valid_reg,
    input wire [ENGINES-1:0] in_hit,

    input wire [(1<<JOB_W)-1:0] xj_urgent,
    input wire [  ENGINES-1:0] demand_reg,
    input wire [  ENGINES-1:0] out_demand,
    input wire [  ENGINES-1:0] out_grant,
    input wire [  ENGINES-1:0] raise
);

  localparam int Jobs = 1 << JOB_W;
  localparam int PageLines = 64;

  wire [31:0] free_count = $countones(~busy_reg);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Jobs running and their next page line
  // ----------------------------------------------------------------------------
  logic [Jobs-1:0] running;
  logic [6:0] next_line[Jobs];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      for (int job = 0; job < Jobs; job++) next_line[job] <= '0;
    end else begin
      if (xo_valid && xo_ready) next_line[xo_job] <= next_line[xo_job] + 7'd1;
      if (xs_valid) running[xs_job] <= 1'b0;
      if (xj_valid && xj_ready) begin
        running[xj_job]   <= 1'b1;
        next_line[xj_job] <= '0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  xo_stable :
  assert property (xo_valid && !xo_ready |=> xo_valid && $stable(
      xo_job
  ) && $stable(
      xo_line
  ) && $stable(
      xo_data
  ));

  xi_stable :
  assert property (xi_valid && !xi_ready |=> xi_valid && $stable(xi_job) && $stable(xi_data));

  xj_unique :
  assert property (xj_valid && xj_ready |-> !running[xj_job]);

  xj_walker_reserve :
  assert property (xj_valid && xj_ready && !xj_demand |-> free_count >= 2);

  xj_one_engine :
  assert property ($onehot0(start) && ((start & busy_reg) == '0));

  xi_running :
  assert property (xi_valid |-> running[xi_job] || (xj_valid && xj_ready && xj_job == xi_job));

  in_routed :
  assert property (in_valid_reg |-> $onehot(in_hit));

  // ----------------------------------------------------------------------------
  // Page lines and job end
  // ----------------------------------------------------------------------------
  xo_running :
  assert property (xo_valid |-> running[xo_job]);

  xo_in_order :
  assert property (xo_valid |-> 7'(xo_line) == next_line[xo_job]);

  xs_running :
  assert property (xs_valid |-> running[xs_job]);

  xs_ok_complete :
  assert property (xs_valid && xs_ok |-> next_line[xs_job] == 7'(PageLines) &&
                   xs_reason == `HIC_MAL_NONE);

  xs_reason_known :
  assert property (xs_valid && !xs_ok |-> xs_reason >= `HIC_MAL_ZERO_OFS &&
                   xs_reason <= `HIC_MAL_IN_SHORT);

  xs_after_lines :
  assert property (xs_valid |-> !(xo_valid && xo_job == xs_job));

  // ----------------------------------------------------------------------------
  // Urgent lines first
  // ----------------------------------------------------------------------------
  urgent_first :
  assert property ((|(out_grant & ~demand_reg)) |-> !(|out_demand));

  urgent_raised :
  assert property (|raise |=> (demand_reg & $past(raise)) == $past(raise));

  // ----------------------------------------------------------------------------
  // Cover points
  // ----------------------------------------------------------------------------
  cover_walker_refused :
  cover property (xj_valid && !xj_ready && !xj_demand && free_count == 1);
  cover_all_running :
  cover property (&busy_reg);
  cover_output_stall :
  cover property (xo_valid && !xo_ready);
  cover_raised :
  cover property (|(raise & ~demand_reg));

endmodule

`ifndef HIC_GLS_DECOMP
bind hic_decomp hic_decomp_chk #(
    .ENGINES(ENGINES),
    .JOB_W  (JOB_W)
) u_decomp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .xj_valid    (xj_valid),
    .xj_ready    (xj_ready),
    .xj_job      (xj_job),
    .xj_length   (xj_length),
    .xj_demand   (xj_demand),
    .xi_valid    (xi_valid),
    .xi_ready    (xi_ready),
    .xi_job      (xi_job),
    .xi_data     (xi_data),
    .xo_valid    (xo_valid),
    .xo_ready    (xo_ready),
    .xo_job      (xo_job),
    .xo_line     (xo_line),
    .xo_data     (xo_data),
    .xs_valid    (xs_valid),
    .xs_job      (xs_job),
    .xs_ok       (xs_ok),
    .xs_reason   (xs_reason),
    .busy_reg    (busy_reg),
    .start       (start),
    .in_valid_reg(in_valid_reg),
    .in_hit      (in_hit),
    .xj_urgent   (xj_urgent),
    .demand_reg  (demand_reg),
    .out_demand  (out_demand),
    .out_grant   (out_grant),
    .raise       (raise)
);
`endif
