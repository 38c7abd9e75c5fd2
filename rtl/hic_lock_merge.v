// ============================================================================
// hic_lock_merge.v : per-lane queues merged round robin
// ============================================================================

module hic_lock_merge #(
    parameter integer LANES      = 4,
    parameter integer DEPTH      = 8,
    parameter integer WIDTH      = 8,
    parameter integer FLOP_LIMIT = 512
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
  localparam integer PointerW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LaneW = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer LastSlot = DEPTH - 1;

  // A lane takes new lookups only while its queue has room for every
  // request that can still reach the dispatch stage.
  localparam integer Reserve = 4;
  localparam integer RoomLimit = DEPTH - Reserve;

  wire [      LANES-1:0] empty;
  wire [      LANES-1:0] full;
  wire [      LANES-1:0] pop;
  wire [LANES*WIDTH-1:0] head;
  wire [      LANES-1:0] grant;

  reg                    out_valid_reg;
  reg  [      LaneW-1:0] out_lane_reg;

  wire                   load = !out_valid_reg || m_ready;

  // ----------------------------------------------------------------------------
  // Lane queues
  // ----------------------------------------------------------------------------
  // Entries are kept in a register file. The granted lane reads its head in
  // the cycle of the grant, and the register file output is the merged
  // output register, which holds while no lane is read.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg  [PointerW-1:0] read_pointer_reg;
      reg  [PointerW-1:0] write_pointer_reg;
      reg  [  CountW-1:0] count_reg;

      wire                do_push = push[lane] && !full[lane];

      always @(posedge clk) begin
        if (!rst_n) begin
          read_pointer_reg  <= {PointerW{1'b0}};
          write_pointer_reg <= {PointerW{1'b0}};
          count_reg         <= {CountW{1'b0}};
        end else begin
          if (do_push) begin
            write_pointer_reg <= (write_pointer_reg == LastSlot[PointerW-1:0]) ?
                {PointerW{1'b0}} : write_pointer_reg + 1'b1;
          end
          if (pop[lane]) begin
            read_pointer_reg <= (read_pointer_reg == LastSlot[PointerW-1:0]) ?
                {PointerW{1'b0}} : read_pointer_reg + 1'b1;
          end
          if (do_push && !pop[lane]) begin
            count_reg <= count_reg + 1'b1;
          end else if (pop[lane] && !do_push) begin
            count_reg <= count_reg - 1'b1;
          end
        end
      end

      hic_ram_1r1w #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .FLOP_LIMIT(FLOP_LIMIT)
      ) u_store (
          .clk  (clk),
          .wen  (do_push),
          .waddr(write_pointer_reg),
          .wdata(push_data[lane*WIDTH+:WIDTH]),
          .ren  (pop[lane]),
          .raddr(read_pointer_reg),
          .rdata(head[lane*WIDTH+:WIDTH])
      );

      assign empty[lane] = (count_reg == {CountW{1'b0}});
      assign full[lane]  = (count_reg == DEPTH[CountW-1:0]);
      assign room[lane]  = (count_reg <= RoomLimit[CountW-1:0]);
      assign pop[lane]   = load && grant[lane] && !empty[lane];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Lane arbitration and output select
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

  reg [LaneW-1:0] grant_lane;

  always @(*) begin : b_grant_lane
    integer index;
    grant_lane = {LaneW{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      if (grant[index]) begin
        grant_lane = index[LaneW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_lane_reg  <= {LaneW{1'b0}};
    end else if (load) begin
      out_valid_reg <= |(~empty);
      out_lane_reg  <= grant_lane;
    end
  end

  assign m_valid = out_valid_reg;
  assign m_data  = head[out_lane_reg*WIDTH+:WIDTH];

endmodule
