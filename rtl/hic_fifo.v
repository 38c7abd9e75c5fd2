// ============================================================================
// hic_fifo.v : synchronous first-word fall-through FIFO
// ============================================================================

module hic_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       full,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PointerW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CountW = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] storage[0:DEPTH-1];

  reg [PointerW-1:0] read_pointer_reg;
  reg [PointerW-1:0] write_pointer_reg;
  reg [CountW-1:0] count_reg;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      read_pointer_reg  <= {PointerW{1'b0}};
      write_pointer_reg <= {PointerW{1'b0}};
      count_reg         <= {CountW{1'b0}};
    end else begin
      if (do_push) begin
        write_pointer_reg <= (write_pointer_reg == DEPTH[PointerW-1:0] - 1'b1) ?
            {PointerW{1'b0}} : write_pointer_reg + 1'b1;
      end
      if (do_pop) begin
        read_pointer_reg <= (read_pointer_reg == DEPTH[PointerW-1:0] - 1'b1) ?
            {PointerW{1'b0}} : read_pointer_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (do_push) begin
      storage[write_pointer_reg] <= push_data;
    end
  end

  assign full     = (count_reg == DEPTH[CountW-1:0]);
  assign empty    = (count_reg == {CountW{1'b0}});
  assign pop_data = storage[read_pointer_reg];
  assign count    = count_reg;

endmodule
