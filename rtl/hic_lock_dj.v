// ============================================================================
// hic_lock_dj.v : decompress-only job queues
// ============================================================================

`include "hic_defs.vh"

module hic_lock_dj #(
    parameter integer LANES = 4,
    parameter integer DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // jobs from the dispatch stage
    input  wire [                    LANES-1:0] push,
    input  wire [        LANES*`HIC_PAGE_W-1:0] push_page,
    input  wire [     LANES*`HIC_PAYLOAD_W-1:0] push_entry,
    input  wire [         LANES*`HIC_TAG_W-1:0] push_tag,
    input  wire [LANES*`HIC_LINE_IN_PAGE_W-1:0] push_line,
    output wire [                    LANES-1:0] room,

    // job lane to hic_mig
    output wire                           dj_valid,
    input  wire                           dj_ready,
    output wire [        `HIC_PAGE_W-1:0] dj_page,
    output wire [     `HIC_PAYLOAD_W-1:0] dj_entry,
    output wire [         `HIC_TAG_W-1:0] dj_tag,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] dj_line
);

  localparam integer JobW = `HIC_PAGE_W + `HIC_PAYLOAD_W + `HIC_TAG_W + `HIC_LINE_IN_PAGE_W;
  localparam integer CountW = $clog2(DEPTH + 1);

  // A lane takes new lookups only while its queue has room for every
  // request that can still reach the dispatch stage.
  localparam integer Reserve = 4;
  localparam integer RoomLimit = DEPTH - Reserve;

  wire [     LANES-1:0] empty;
  wire [     LANES-1:0] pop;
  wire [LANES*JobW-1:0] head;
  wire [     LANES-1:0] grant;

  reg                   out_valid_reg;
  reg  [      JobW-1:0] out_job_reg;

  wire                  load = !out_valid_reg || dj_ready;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CountW-1:0] count;
      wire              full;

      hic_fifo #(
          .WIDTH(JobW),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push(push[lane]),
          .push_data({
            push_page[lane*`HIC_PAGE_W+:`HIC_PAGE_W],
            push_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W],
            push_tag[lane*`HIC_TAG_W+:`HIC_TAG_W],
            push_line[lane*`HIC_LINE_IN_PAGE_W+:`HIC_LINE_IN_PAGE_W]
          }),
          .full(full),
          .pop(pop[lane]),
          .pop_data(head[lane*JobW+:JobW]),
          .empty(empty[lane]),
          .count(count)
      );

      assign room[lane] = (count <= RoomLimit[CountW-1:0]);
      assign pop[lane]  = load && grant[lane];
    end
  endgenerate

  hic_rr_arb #(
      .N(LANES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (~empty),
      .advance(load),
      .grant  (grant)
  );

  // output register
  reg [JobW-1:0] granted_job;

  always @(*) begin : b_select
    integer index;
    granted_job = {JobW{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      granted_job = granted_job | (head[index*JobW+:JobW] & {JobW{grant[index]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_job_reg   <= {JobW{1'b0}};
    end else if (load) begin
      out_valid_reg <= |(~empty);
      out_job_reg   <= granted_job;
    end
  end

  assign dj_valid = out_valid_reg;
  assign {dj_page, dj_entry, dj_tag, dj_line} = out_job_reg;

endmodule
