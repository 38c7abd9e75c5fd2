// ============================================================================
// hic_meta_mux_chk.sv : metadata mux grants, routing and fairness
// ============================================================================

`include "hic_defs.vh"

module hic_meta_mux_chk (
    input logic clk,
    input logic rst_n,

    input logic [              3:0] mr_request,
    input logic [              3:0] mr_granted,
    input logic [4*`HIC_DSRC_W-1:0] mr_sources,
    input logic [              3:0] mw_request,
    input logic [              3:0] mw_granted,
    input logic [4*`HIC_DSRC_W-1:0] mw_sources,
    input logic [              3:0] mrr_routed,
    input logic [              3:0] mbr_routed,

    input logic                   m_mr_valid,
    input logic                   m_mr_ready,
    input logic [`HIC_LINE_W-1:0] m_mr_addr,
    input logic [`HIC_DSRC_W-1:0] m_mr_src,
    input logic                   m_mw_valid,
    input logic                   m_mw_ready,
    input logic [`HIC_LINE_W-1:0] m_mw_addr,
    input logic [`HIC_DSRC_W-1:0] m_mw_src,
    input logic [`HIC_DATA_W-1:0] m_mw_data,
    input logic                   m_mrr_valid,
    input logic [`HIC_DSRC_W-1:0] m_mrr_src,
    input logic                   m_mbr_valid,
    input logic [`HIC_DSRC_W-1:0] m_mbr_src
);

  localparam int SrcW = `HIC_DSRC_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // requester of a source: 0 to 31 cache, 32 to 47 allocator, 48 to 55
  // walker, 56 to 63 heat sweep
  function automatic int owner(input logic [SrcW-1:0] src);
    if (src < 32) return 0;
    if (src < 48) return 1;
    if (src < 56) return 2;
    return 3;
  endfunction

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic reset_held = 1'b0;
  always_ff @(posedge clk) reset_held <= !rst_n;

  reset_quiet :
  assert property (disable iff (1'b0) !rst_n && reset_held |->
      !m_mr_valid && !m_mw_valid && !(|mr_granted) && !(|mw_granted));

  // ----------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------
  for (genvar requester = 0; requester < 4; requester++) begin : g_requester
    int read_passed;
    int write_passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !mr_request[requester] || mr_granted[requester]) read_passed <= 0;
      else if (m_mr_valid && m_mr_ready) read_passed <= read_passed + 1;
      if (!rst_n || !mw_request[requester] || mw_granted[requester]) write_passed <= 0;
      else if (m_mw_valid && m_mw_ready) write_passed <= write_passed + 1;
    end

    // every requester uses its own source group
    read_group :
    assert property (mr_request[requester] |-> owner(
        mr_sources[requester*SrcW+:SrcW]
    ) == requester);
    write_group :
    assert property (mw_request[requester] |-> owner(
        mw_sources[requester*SrcW+:SrcW]
    ) == requester);

    // round robin: a waiting requester sees at most three others go first
    read_fair :
    assert property (read_passed <= 3);
    write_fair :
    assert property (write_passed <= 3);

    // a grant goes only to a requester that asks
    read_grant_asked :
    assert property (mr_granted[requester] |-> mr_request[requester]);
    write_grant_asked :
    assert property (mw_granted[requester] |-> mw_request[requester]);
  end

  read_one_grant :
  assert property ($onehot0(mr_granted));
  write_one_grant :
  assert property ($onehot0(mw_granted));
  read_handshake :
  assert property ((m_mr_valid && m_mr_ready) == (|mr_granted));
  write_handshake :
  assert property ((m_mw_valid && m_mw_ready) == (|mw_granted));
  read_valid :
  assert property (m_mr_valid == (|mr_request));
  write_valid :
  assert property (m_mw_valid == (|mw_request));

  // a request that waits keeps its place and its payload
  read_stable :
  assert property (m_mr_valid && !m_mr_ready |=> $stable({m_mr_addr, m_mr_src}) || !m_mr_valid);
  write_stable :
  assert property (m_mw_valid && !m_mw_ready |=> $stable(
      {m_mw_addr, m_mw_src, m_mw_data}
  ) || !m_mw_valid);

  // ----------------------------------------------------------------------------
  // Responses
  // ----------------------------------------------------------------------------
  read_route :
  assert property (m_mrr_valid |-> mrr_routed == (4'b0001 << owner(m_mrr_src)));
  write_route :
  assert property (m_mbr_valid |-> mbr_routed == (4'b0001 << owner(m_mbr_src)));
  read_route_idle :
  assert property (!m_mrr_valid |-> mrr_routed == 4'b0000);
  write_route_idle :
  assert property (!m_mbr_valid |-> mbr_routed == 4'b0000);

endmodule

bind hic_meta_mux hic_meta_mux_chk u_meta_mux_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .mr_request ({heat_mr_valid, walk_mr_valid, alloc_mr_valid, cache_mr_valid}),
    .mr_granted ({heat_mr_ready, walk_mr_ready, alloc_mr_ready, cache_mr_ready}),
    .mr_sources ({heat_mr_src, walk_mr_src, alloc_mr_src, cache_mr_src}),
    .mw_request ({heat_mw_valid, walk_mw_valid, alloc_mw_valid, cache_mw_valid}),
    .mw_granted ({heat_mw_ready, walk_mw_ready, alloc_mw_ready, cache_mw_ready}),
    .mw_sources ({heat_mw_src, walk_mw_src, alloc_mw_src, cache_mw_src}),
    .mrr_routed ({heat_mrr_valid, walk_mrr_valid, alloc_mrr_valid, cache_mrr_valid}),
    .mbr_routed ({heat_mbr_valid, walk_mbr_valid, alloc_mbr_valid, cache_mbr_valid}),
    .m_mr_valid (m_mr_valid),
    .m_mr_ready (m_mr_ready),
    .m_mr_addr  (m_mr_addr),
    .m_mr_src   (m_mr_src),
    .m_mw_valid (m_mw_valid),
    .m_mw_ready (m_mw_ready),
    .m_mw_addr  (m_mw_addr),
    .m_mw_src   (m_mw_src),
    .m_mw_data  (m_mw_data),
    .m_mrr_valid(m_mrr_valid),
    .m_mrr_src  (m_mrr_src),
    .m_mbr_valid(m_mbr_valid),
    .m_mbr_src  (m_mbr_src)
);
