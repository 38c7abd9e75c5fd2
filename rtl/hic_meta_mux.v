// ============================================================================
// hic_meta_mux.v : four metadata requesters onto one arbiter port
// ============================================================================

`include "hic_defs.vh"

module hic_meta_mux (
    input wire clk,
    input wire rst_n,

    // metadata cache, sources 0 to 31
    input  wire                   cache_mr_valid,
    output wire                   cache_mr_ready,
    input  wire [`HIC_LINE_W-1:0] cache_mr_addr,
    input  wire [`HIC_DSRC_W-1:0] cache_mr_src,
    input  wire                   cache_mw_valid,
    output wire                   cache_mw_ready,
    input  wire [`HIC_LINE_W-1:0] cache_mw_addr,
    input  wire [`HIC_DSRC_W-1:0] cache_mw_src,
    input  wire [`HIC_DATA_W-1:0] cache_mw_data,
    input  wire [`HIC_STRB_W-1:0] cache_mw_strb,
    output wire                   cache_mrr_valid,
    output wire                   cache_mbr_valid,

    // allocator bitmap engine, sources 32 to 47
    input  wire                   alloc_mr_valid,
    output wire                   alloc_mr_ready,
    input  wire [`HIC_LINE_W-1:0] alloc_mr_addr,
    input  wire [`HIC_DSRC_W-1:0] alloc_mr_src,
    input  wire                   alloc_mw_valid,
    output wire                   alloc_mw_ready,
    input  wire [`HIC_LINE_W-1:0] alloc_mw_addr,
    input  wire [`HIC_DSRC_W-1:0] alloc_mw_src,
    input  wire [`HIC_DATA_W-1:0] alloc_mw_data,
    input  wire [`HIC_STRB_W-1:0] alloc_mw_strb,
    output wire                   alloc_mrr_valid,
    output wire                   alloc_mbr_valid,

    // table walker, sources 48 to 55
    input  wire                   walk_mr_valid,
    output wire                   walk_mr_ready,
    input  wire [`HIC_LINE_W-1:0] walk_mr_addr,
    input  wire [`HIC_DSRC_W-1:0] walk_mr_src,
    input  wire                   walk_mw_valid,
    output wire                   walk_mw_ready,
    input  wire [`HIC_LINE_W-1:0] walk_mw_addr,
    input  wire [`HIC_DSRC_W-1:0] walk_mw_src,
    input  wire [`HIC_DATA_W-1:0] walk_mw_data,
    input  wire [`HIC_STRB_W-1:0] walk_mw_strb,
    output wire                   walk_mrr_valid,
    output wire                   walk_mbr_valid,

    // heat sweep, sources 56 to 63
    input  wire                   heat_mr_valid,
    output wire                   heat_mr_ready,
    input  wire [`HIC_LINE_W-1:0] heat_mr_addr,
    input  wire [`HIC_DSRC_W-1:0] heat_mr_src,
    input  wire                   heat_mw_valid,
    output wire                   heat_mw_ready,
    input  wire [`HIC_LINE_W-1:0] heat_mw_addr,
    input  wire [`HIC_DSRC_W-1:0] heat_mw_src,
    input  wire [`HIC_DATA_W-1:0] heat_mw_data,
    input  wire [`HIC_STRB_W-1:0] heat_mw_strb,
    output wire                   heat_mrr_valid,
    output wire                   heat_mbr_valid,

    // shared response fields
    output wire [`HIC_DSRC_W-1:0] s_mrr_src,
    output wire [`HIC_DATA_W-1:0] s_mrr_data,
    output wire [            1:0] s_mrr_resp,
    output wire [`HIC_DSRC_W-1:0] s_mbr_src,
    output wire [            1:0] s_mbr_resp,

    // arbiter metadata port
    output wire                   m_mr_valid,
    input  wire                   m_mr_ready,
    output wire [`HIC_LINE_W-1:0] m_mr_addr,
    output wire [`HIC_DSRC_W-1:0] m_mr_src,
    output wire                   m_mw_valid,
    input  wire                   m_mw_ready,
    output wire [`HIC_LINE_W-1:0] m_mw_addr,
    output wire [`HIC_DSRC_W-1:0] m_mw_src,
    output wire [`HIC_DATA_W-1:0] m_mw_data,
    output wire [`HIC_STRB_W-1:0] m_mw_strb,
    input  wire                   m_mrr_valid,
    input  wire [`HIC_DSRC_W-1:0] m_mrr_src,
    input  wire [`HIC_DATA_W-1:0] m_mrr_data,
    input  wire [            1:0] m_mrr_resp,
    input  wire                   m_mbr_valid,
    input  wire [`HIC_DSRC_W-1:0] m_mbr_src,
    input  wire [            1:0] m_mbr_resp
);

  localparam integer Requesters = 4;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer SrcW = `HIC_DSRC_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer StrbW = `HIC_STRB_W;
  localparam integer ReadW = SrcW + LineW;
  localparam integer WriteW = SrcW + LineW + StrbW + DataW;

  // requester order in the vectors below
  localparam integer Cache = 0;
  localparam integer Alloc = 1;
  localparam integer Walk = 2;
  localparam integer Heat = 3;

  // ----------------------------------------------------------------------------
  // Read requests
  // ----------------------------------------------------------------------------
  wire [Requesters-1:0] read_request = {
    heat_mr_valid, walk_mr_valid, alloc_mr_valid, cache_mr_valid
  };
  wire [Requesters*ReadW-1:0] read_payload = {
    {heat_mr_src, heat_mr_addr},
    {walk_mr_src, walk_mr_addr},
    {alloc_mr_src, alloc_mr_addr},
    {cache_mr_src, cache_mr_addr}
  };
  wire [Requesters-1:0] read_grant;
  wire read_go = (|read_request) && m_mr_ready;
  reg [ReadW-1:0] read_pick;

  // A grant that waits for ready is held, so the request stays stable.
  reg [Requesters-1:0] read_held_reg;
  reg read_hold_reg;

  hic_rr_arb #(
      .N(Requesters)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (read_hold_reg ? read_held_reg : read_request),
      .advance(read_go),
      .grant  (read_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_hold_reg <= 1'b0;
    end else begin
      read_hold_reg <= (|read_request) && !m_mr_ready;
    end
  end

  always @(posedge clk) begin
    read_held_reg <= read_grant;
  end

  integer read_index;
  always @(*) begin
    read_pick = {ReadW{1'b0}};
    for (read_index = 0; read_index < Requesters; read_index = read_index + 1) begin
      read_pick = read_pick |
          ({ReadW{read_grant[read_index]}} & read_payload[read_index*ReadW+:ReadW]);
    end
  end

  assign m_mr_valid     = (|read_request);
  assign m_mr_addr      = read_pick[LineW-1:0];
  assign m_mr_src       = read_pick[LineW+:SrcW];
  assign cache_mr_ready = m_mr_ready && read_grant[Cache];
  assign alloc_mr_ready = m_mr_ready && read_grant[Alloc];
  assign walk_mr_ready  = m_mr_ready && read_grant[Walk];
  assign heat_mr_ready  = m_mr_ready && read_grant[Heat];

  // ----------------------------------------------------------------------------
  // Write requests
  // ----------------------------------------------------------------------------
  wire [Requesters-1:0] write_request = {
    heat_mw_valid, walk_mw_valid, alloc_mw_valid, cache_mw_valid
  };
  wire [Requesters*WriteW-1:0] write_payload = {
    {heat_mw_src, heat_mw_addr, heat_mw_strb, heat_mw_data},
    {walk_mw_src, walk_mw_addr, walk_mw_strb, walk_mw_data},
    {alloc_mw_src, alloc_mw_addr, alloc_mw_strb, alloc_mw_data},
    {cache_mw_src, cache_mw_addr, cache_mw_strb, cache_mw_data}
  };
  wire [Requesters-1:0] write_grant;
  wire write_go = (|write_request) && m_mw_ready;
  reg [WriteW-1:0] write_pick;

  // A grant that waits for ready is held, so the request stays stable.
  reg [Requesters-1:0] write_held_reg;
  reg write_hold_reg;

  hic_rr_arb #(
      .N(Requesters)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (write_hold_reg ? write_held_reg : write_request),
      .advance(write_go),
      .grant  (write_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      write_hold_reg <= 1'b0;
    end else begin
      write_hold_reg <= (|write_request) && !m_mw_ready;
    end
  end

  always @(posedge clk) begin
    write_held_reg <= write_grant;
  end

  integer write_index;
  always @(*) begin
    write_pick = {WriteW{1'b0}};
    for (write_index = 0; write_index < Requesters; write_index = write_index + 1) begin
      write_pick = write_pick |
          ({WriteW{write_grant[write_index]}} & write_payload[write_index*WriteW+:WriteW]);
    end
  end

  assign m_mw_valid     = (|write_request);
  assign m_mw_data      = write_pick[DataW-1:0];
  assign m_mw_strb      = write_pick[DataW+:StrbW];
  assign m_mw_addr      = write_pick[DataW+StrbW+:LineW];
  assign m_mw_src       = write_pick[DataW+StrbW+LineW+:SrcW];
  assign cache_mw_ready = m_mw_ready && write_grant[Cache];
  assign alloc_mw_ready = m_mw_ready && write_grant[Alloc];
  assign walk_mw_ready  = m_mw_ready && write_grant[Walk];
  assign heat_mw_ready  = m_mw_ready && write_grant[Heat];

  // ----------------------------------------------------------------------------
  // Responses
  // ----------------------------------------------------------------------------
  // The source group is decoded from the top bits: 0 to 31 cache, 32 to 47
  // allocator, 48 to 55 walker and 56 to 63 heat sweep.
  function automatic [Requesters-1:0] group_of(input [SrcW-1:0] src);
    begin
      group_of = 4'b0000;
      if (!src[SrcW-1]) begin
        group_of[Cache] = 1'b1;
      end else if (!src[SrcW-2]) begin
        group_of[Alloc] = 1'b1;
      end else if (!src[SrcW-3]) begin
        group_of[Walk] = 1'b1;
      end else begin
        group_of[Heat] = 1'b1;
      end
    end
  endfunction

  wire [Requesters-1:0] read_route = {Requesters{m_mrr_valid}} & group_of(m_mrr_src);
  wire [Requesters-1:0] write_route = {Requesters{m_mbr_valid}} & group_of(m_mbr_src);

  assign cache_mrr_valid = read_route[Cache];
  assign alloc_mrr_valid = read_route[Alloc];
  assign walk_mrr_valid = read_route[Walk];
  assign heat_mrr_valid = read_route[Heat];
  assign cache_mbr_valid = write_route[Cache];
  assign alloc_mbr_valid = write_route[Alloc];
  assign walk_mbr_valid = write_route[Walk];
  assign heat_mbr_valid = write_route[Heat];

  assign s_mrr_src = m_mrr_src;
  assign s_mrr_data = m_mrr_data;
  assign s_mrr_resp = m_mrr_resp;
  assign s_mbr_src = m_mbr_src;
  assign s_mbr_resp = m_mbr_resp;

endmodule
