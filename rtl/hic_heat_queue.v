// ============================================================================
// hic_heat_queue.v : candidate queue of table line page pairs
// ============================================================================

`include "hic_defs.vh"

module hic_heat_queue #(
    parameter integer DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // flush drains one record a cycle and hides the head
    input wire flush,

    // one table line, up to two pages
    input wire                   push,
    input wire [            1:0] push_pick,
    input wire [`HIC_PAGE_W-2:0] push_pair,

    // one page at a time
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [`HIC_PAGE_W-1:0] out_page,

    // a line was lost to a full queue
    output wire dropped,

    // records held
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam integer PairW = `HIC_PAGE_W - 1;
  localparam integer RecordW = 2 + PairW;

  wire                       full;
  wire                       empty;
  wire [        RecordW-1:0] head;
  wire [$clog2(DEPTH+1)-1:0] count;
  reg                        first_done_reg;

  wire [                1:0] head_pick = head[RecordW-1-:2];
  wire [          PairW-1:0] head_pair = head[PairW-1:0];

  // the odd page goes second
  wire                       head_odd = !head_pick[0] || first_done_reg;
  wire                       out_fire = out_valid && out_ready;
  wire                       last_page = head_odd || !head_pick[1];
  wire                       pop = !empty && (flush || (out_fire && last_page));

  hic_fifo #(
      .WIDTH(RecordW),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push && !flush && !full),
      .push_data({push_pick, push_pair}),
      .full     (full),
      .pop      (pop),
      .pop_data (head),
      .empty    (empty),
      .count    (count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      first_done_reg <= 1'b0;
    end else if (pop) begin
      first_done_reg <= 1'b0;
    end else if (out_fire) begin
      first_done_reg <= 1'b1;
    end
  end

  assign out_valid = !empty && !flush;
  assign out_page  = {head_pair, head_odd};
  assign dropped   = push && !flush && full;

  assign level     = count;

endmodule
