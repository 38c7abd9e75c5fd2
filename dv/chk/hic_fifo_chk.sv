// ============================================================================
// hic_fifo_chk.sv : FIFO overflow, underflow and count checks
// ============================================================================

module hic_fifo_chk #(
    parameter integer DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       push,
    input wire                       full,
    input wire                       pop,
    input wire                       empty,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); push_not_full :
  assert property (push |-> !full);
  pop_not_empty :
  assert property (pop |-> !empty);
  count_bounded :
  assert property (32'(count) <= DEPTH);
  count_step :
  assert property (push && !pop |=> count == $past(count) + 1'b1);
  count_drop :
  assert property (pop && !push |=> count == $past(count) - 1'b1);

endmodule

bind hic_fifo hic_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
