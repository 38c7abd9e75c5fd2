// ============================================================================
// hic_fifo_ram_chk.sv : register file FIFO order and occupancy checks
// ============================================================================

module hic_fifo_ram_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 64
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       push,
    input wire [          WIDTH-1:0] push_data,
    input wire                       full,
    input wire                       pop,
    input wire [          WIDTH-1:0] pop_data,
    input wire                       empty,
    input wire [$clog2(DEPTH+1)-1:0] count,
    input wire                       fetch,
    input wire                       store,
    input wire [  $clog2(DEPTH)-1:0] read_pointer,
    input wire [  $clog2(DEPTH)-1:0] write_pointer
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Reference queue
  // ----------------------------------------------------------------------------
  logic [WIDTH-1:0] expected[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop && !empty) begin
        head_in_order :
        assert (expected.size() > 0 && pop_data == expected[0])
        else $error("FIFO head %h, expected %h", pop_data, expected.size() > 0 ? expected[0] : '0);
        if (expected.size() > 0) begin
          void'(expected.pop_front());
        end
      end
      if (push && !full) begin
        expected.push_back(push_data);
      end
    end
  end

  count_matches :
  assert property (32'(count) == expected.size());

  // ----------------------------------------------------------------------------
  // Register file port
  // ----------------------------------------------------------------------------
  // The macros return unknown data for a read of the row written in the same
  // cycle.
  rows_apart :
  assert property (fetch && store |-> read_pointer != write_pointer);

endmodule

bind hic_fifo_ram hic_fifo_chk #(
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

bind hic_fifo_ram hic_fifo_ram_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_ram_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .push_data    (push_data),
    .full         (full),
    .pop          (pop),
    .pop_data     (pop_data),
    .empty        (empty),
    .count        (count),
    .fetch        (fetch),
    .store        (store),
    .read_pointer (read_pointer_reg),
    .write_pointer(write_pointer_reg)
);
