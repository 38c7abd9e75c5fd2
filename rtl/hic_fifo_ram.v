// ============================================================================
// hic_fifo_ram.v : first-word fall-through FIFO over a register file
// ============================================================================

module hic_fifo_ram #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 64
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

  localparam integer PointerW = $clog2(DEPTH);
  localparam integer CountW = $clog2(DEPTH + 1);
  localparam integer HeadDepth = 2;
  localparam integer HeadCountW = 2;

  // ----------------------------------------------------------------------------
  // Occupancy
  // ----------------------------------------------------------------------------
  // The oldest entries wait in a head buffer of two registers and the rest in
  // the register file. A push goes straight to the head buffer while the file
  // holds nothing and no read of it is in flight, so an entry is visible in the
  // cycle after its push, as in hic_fifo.
  reg  [    CountW-1:0] count_reg;
  reg  [    CountW-1:0] stored_reg;
  reg  [  PointerW-1:0] write_pointer_reg;
  reg  [  PointerW-1:0] read_pointer_reg;
  reg                   fetch_reg;
  reg  [HeadCountW-1:0] head_count_reg;
  reg  [     WIDTH-1:0] head_reg                [0:HeadDepth-1];
  wire [     WIDTH-1:0] fetch_data;

  wire                  do_push = push && !full;
  wire                  do_pop = pop && !empty;

  assign full     = (count_reg == DEPTH[CountW-1:0]);
  assign empty    = (head_count_reg == {HeadCountW{1'b0}});
  assign count    = count_reg;
  assign pop_data = head_reg[0];

  // A read is started while the head buffer keeps room for it and for the
  // read already in flight.
  wire [HeadCountW:0] head_after = {1'b0, head_count_reg} + {{HeadCountW{1'b0}}, fetch_reg} -
      {{HeadCountW{1'b0}}, do_pop};
  wire fetch = (stored_reg != {CountW{1'b0}}) && (head_after < HeadDepth[HeadCountW:0]);
  wire bypass = do_push && (stored_reg == {CountW{1'b0}}) && !fetch_reg &&
      (head_after < HeadDepth[HeadCountW:0]);
  wire store = do_push && !bypass;

  // ----------------------------------------------------------------------------
  // Register file
  // ----------------------------------------------------------------------------
  hic_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .FLOP_LIMIT(0)
  ) u_ram (
      .clk  (clk),
      .wen  (store),
      .waddr(write_pointer_reg),
      .wdata(push_data),
      .ren  (fetch),
      .raddr(read_pointer_reg),
      .rdata(fetch_data)
  );

  // ----------------------------------------------------------------------------
  // Pointers and counts
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg         <= {CountW{1'b0}};
      stored_reg        <= {CountW{1'b0}};
      write_pointer_reg <= {PointerW{1'b0}};
      read_pointer_reg  <= {PointerW{1'b0}};
      fetch_reg         <= 1'b0;
      head_count_reg    <= {HeadCountW{1'b0}};
    end else begin
      fetch_reg <= fetch;
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
      if (store && !fetch) begin
        stored_reg <= stored_reg + 1'b1;
      end else if (fetch && !store) begin
        stored_reg <= stored_reg - 1'b1;
      end
      if (store) begin
        write_pointer_reg <= (write_pointer_reg == DEPTH[PointerW-1:0] - 1'b1) ?
            {PointerW{1'b0}} : write_pointer_reg + 1'b1;
      end
      if (fetch) begin
        read_pointer_reg <= (read_pointer_reg == DEPTH[PointerW-1:0] - 1'b1) ?
            {PointerW{1'b0}} : read_pointer_reg + 1'b1;
      end
      head_count_reg <= head_after[HeadCountW-1:0] + {{(HeadCountW - 1) {1'b0}}, bypass};
    end
  end

  // ----------------------------------------------------------------------------
  // Head buffer
  // ----------------------------------------------------------------------------
  // At most one entry arrives a cycle, from the read in flight or from a
  // bypassed push, never both.
  wire arrive = fetch_reg || bypass;
  wire [WIDTH-1:0] arrive_data = fetch_reg ? fetch_data : push_data;
  wire             arrive_second = do_pop ? (head_count_reg == HeadDepth[HeadCountW-1:0]) :
      (head_count_reg == {{(HeadCountW - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (do_pop) begin
      head_reg[0] <= head_reg[1];
    end
    if (arrive) begin
      head_reg[arrive_second] <= arrive_data;
    end
  end

endmodule
