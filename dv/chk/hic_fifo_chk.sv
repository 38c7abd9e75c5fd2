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

  localparam int CountW = $clog2(DEPTH + 1);

  // ----------------------------------------------------------------------------
  // Rule bits
  // ----------------------------------------------------------------------------
  localparam int PushFull = 0;
  localparam int PopEmpty = 1;
  localparam int CountBound = 2;
  localparam int CountStep = 3;
  localparam int CountDrop = 4;
  localparam int Rules = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // lone push or pop of the last cycle
  logic              push_before;
  logic              pop_before;
  logic [CountW-1:0] count_before;

  always_ff @(posedge clk) begin
    push_before  <= rst_n && push && !pop;
    pop_before   <= rst_n && pop && !push;
    count_before <= count;
  end

  // The rules are checked by one assertion, because Verilator spends two
  // assertion control calls on every assertion of every FIFO each cycle.
  function automatic logic [Rules-1:0] broken(
      input logic push_now, input logic full_now, input logic pop_now, input logic empty_now,
      input logic [CountW-1:0] count_now, input logic push_last, input logic pop_last,
      input logic [CountW-1:0] count_last);
    broken[PushFull]   = push_now && full_now;
    broken[PopEmpty]   = pop_now && empty_now;
    broken[CountBound] = 32'(count_now) > DEPTH;
    broken[CountStep]  = push_last && count_now != count_last + 1'b1;
    broken[CountDrop]  = pop_last && count_now != count_last - 1'b1;
  endfunction

  fifo_rules :
  assert property (broken(
      push, full, pop, empty, count, push_before, pop_before, count_before
  ) == '0)
  else
    $error(
        "FIFO rules broken %b (bit 0 push when full, 1 pop when empty, 2 count past %0d, 3 count after push, 4 count after pop)",
        broken(
            push, full, pop, empty, count, push_before, pop_before, count_before
        ),
        DEPTH
    );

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
