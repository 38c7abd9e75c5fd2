// ============================================================================
// hic_far_dq.v : demand far line queues of the bank lanes
// ============================================================================

`include "hic_defs.vh"

module hic_far_dq #(
    parameter integer LANES = 4,
    parameter integer DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // far lines from the dispatch stage
    input  wire [            LANES-1:0] push,
    input  wire [            LANES-1:0] push_write,
    input  wire [LANES*`HIC_LINE_W-1:0] push_addr,
    input  wire [LANES*`HIC_LINE_W-1:0] push_line,
    input  wire [ LANES*`HIC_TAG_W-1:0] push_tag,
    output wire [            LANES-1:0] room,

    // demand lane to hic_far
    output wire                   fh_valid,
    input  wire                   fh_ready,
    output wire                   fh_write,
    output wire [`HIC_LINE_W-1:0] fh_addr,
    output wire [`HIC_LINE_W-1:0] fh_line,
    output wire [ `HIC_TAG_W-1:0] fh_tag
);

  localparam integer ReqW = 1 + 2 * `HIC_LINE_W + `HIC_TAG_W;
  localparam integer CountW = $clog2(DEPTH + 1);

  // A lane takes new lookups only while its queue has room for every
  // request that can still reach the dispatch stage.
  localparam integer Reserve = 4;
  localparam integer RoomLimit = DEPTH - Reserve;

  wire [     LANES-1:0] empty;
  wire [     LANES-1:0] pop;
  wire [LANES*ReqW-1:0] head;
  wire [     LANES-1:0] grant;

  reg                   out_valid_reg;
  reg  [      ReqW-1:0] out_req_reg;

  wire                  load = !out_valid_reg || fh_ready;

  // ----------------------------------------------------------------------------
  // Lane queues
  // ----------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CountW-1:0] count;
      wire              full;

      hic_fifo #(
          .WIDTH(ReqW),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push(push[lane]),
          .push_data({
            push_write[lane],
            push_addr[lane*`HIC_LINE_W+:`HIC_LINE_W],
            push_line[lane*`HIC_LINE_W+:`HIC_LINE_W],
            push_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]
          }),
          .full(full),
          .pop(pop[lane]),
          .pop_data(head[lane*ReqW+:ReqW]),
          .empty(empty[lane]),
          .count(count)
      );

      assign room[lane] = (count <= RoomLimit[CountW-1:0]);
      assign pop[lane]  = load && grant[lane];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Lane arbitration and output register
  // ----------------------------------------------------------------------------
  hic_rr_arb #(
      .N(LANES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (~empty),
      .advance(load),
      .grant  (grant)
  );

  reg [ReqW-1:0] granted_req;

  always @(*) begin : b_select
    integer index;
    granted_req = {ReqW{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      granted_req = granted_req | (head[index*ReqW+:ReqW] & {ReqW{grant[index]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_req_reg   <= {ReqW{1'b0}};
    end else if (load) begin
      out_valid_reg <= |(~empty);
      out_req_reg   <= granted_req;
    end
  end

  assign fh_valid = out_valid_reg;
  assign {fh_write, fh_addr, fh_line, fh_tag} = out_req_reg;

endmodule
