// ============================================================================
// hic_lock_merge.v : per-lane queues merged round robin
// ============================================================================

module hic_lock_merge #(
    parameter integer LANES = 4,
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    // entries from the dispatch stage
    input  wire [      LANES-1:0] push,
    input  wire [LANES*WIDTH-1:0] push_data,
    output wire [      LANES-1:0] room,

    // merged lane
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam integer CountW = $clog2(DEPTH + 1);

  // A lane takes new lookups only while its queue has room for every
  // request that can still reach the dispatch stage.
  localparam integer Reserve = 4;
  localparam integer RoomLimit = DEPTH - Reserve;

  wire [      LANES-1:0] empty;
  wire [      LANES-1:0] pop;
  wire [LANES*WIDTH-1:0] head;
  wire [      LANES-1:0] grant;

  reg                    out_valid_reg;
  reg  [      WIDTH-1:0] out_data_reg;

  wire                   load = !out_valid_reg || m_ready;

  // ----------------------------------------------------------------------------
  // Lane queues
  // ----------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CountW-1:0] count;
      wire              full;

      hic_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (push[lane]),
          .push_data(push_data[lane*WIDTH+:WIDTH]),
          .full     (full),
          .pop      (pop[lane]),
          .pop_data (head[lane*WIDTH+:WIDTH]),
          .empty    (empty[lane]),
          .count    (count)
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

  reg [WIDTH-1:0] granted_data;

  always @(*) begin : b_select
    integer index;
    granted_data = {WIDTH{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      granted_data = granted_data | (head[index*WIDTH+:WIDTH] & {WIDTH{grant[index]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_data_reg  <= {WIDTH{1'b0}};
    end else if (load) begin
      out_valid_reg <= |(~empty);
      out_data_reg  <= granted_data;
    end
  end

  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

endmodule
