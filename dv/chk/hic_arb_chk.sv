// ============================================================================
// hic_arb_chk.sv : master handshakes, IDs, credits and shares
// ============================================================================

`include "hic_defs.vh"

module hic_arb_chk #(
    parameter integer RD_CREDITS      = 64,
    parameter integer WR_CREDITS      = 48,
    parameter integer META_RD_RESERVE = 4,
    parameter integer META_WR_RESERVE = 4,
    parameter integer MIG_RD_RESERVE  = 4,
    parameter integer MIG_WR_RESERVE  = 4,
    parameter integer LINE_SLOTS      = 16,
    parameter integer W_QUEUE_DEPTH   = 8,
    parameter integer W_OUT_DEPTH     = 3,
    parameter integer RD_COUNT_W      = $clog2(RD_CREDITS + 1),
    parameter integer WR_COUNT_W      = $clog2(WR_CREDITS + 1)
) (
    input wire clk,
    input wire rst_n,

    // unit ports
    input wire [`HIC_MC_BANKS-1:0] dq_ready,
    input wire                     mr_ready,
    input wire                     mw_valid,
    input wire                     mw_ready,
    input wire                     mrr_valid,
    input wire                     mbr_valid,
    input wire                     gr_ready,
    input wire                     gw_valid,
    input wire                     gw_ready,
    input wire                     grr_valid,
    input wire                     gbr_valid,
    input wire [              1:0] rr_valid,
    input wire [              1:0] br_valid,
    input wire [              1:0] wd_req,
    input wire [              1:0] fetch_go,
    input wire [              3:0] fetch_source,

    // line buffers and W queues
    input wire [               LINE_SLOTS-1:0] meta_free,
    input wire [               LINE_SLOTS-1:0] mig_free,
    input wire [       $clog2(LINE_SLOTS)-1:0] meta_slot,
    input wire [       $clog2(LINE_SLOTS)-1:0] mig_slot,
    input wire                                 meta_release,
    input wire                                 mig_release,
    input wire [       $clog2(LINE_SLOTS)-1:0] meta_release_index,
    input wire [       $clog2(LINE_SLOTS)-1:0] mig_release_index,
    input wire [                          1:0] w_out_full,
    input wire [                          1:0] w_out_pending,
    input wire [  2*$clog2(W_OUT_DEPTH+1)-1:0] w_out_count,
    input wire [2*$clog2(W_QUEUE_DEPTH+1)-1:0] w_queue_count,

    // master ports
    input wire [  `HIC_ID_W-1:0] m0_awid,
    input wire [`HIC_ADDR_W-1:0] m0_awaddr,
    input wire [ `HIC_LEN_W-1:0] m0_awlen,
    input wire [            2:0] m0_awsize,
    input wire [            1:0] m0_awburst,
    input wire                   m0_awlock,
    input wire [            3:0] m0_awcache,
    input wire [            2:0] m0_awprot,
    input wire [            3:0] m0_awqos,
    input wire                   m0_awvalid,
    input wire                   m0_awready,
    input wire [`HIC_DATA_W-1:0] m0_wdata,
    input wire [`HIC_STRB_W-1:0] m0_wstrb,
    input wire                   m0_wlast,
    input wire                   m0_wvalid,
    input wire                   m0_wready,
    input wire [  `HIC_ID_W-1:0] m0_bid,
    input wire                   m0_bvalid,
    input wire                   m0_bready,
    input wire [  `HIC_ID_W-1:0] m0_arid,
    input wire [`HIC_ADDR_W-1:0] m0_araddr,
    input wire [ `HIC_LEN_W-1:0] m0_arlen,
    input wire [            2:0] m0_arsize,
    input wire [            1:0] m0_arburst,
    input wire                   m0_arlock,
    input wire [            3:0] m0_arcache,
    input wire [            2:0] m0_arprot,
    input wire [            3:0] m0_arqos,
    input wire                   m0_arvalid,
    input wire                   m0_arready,
    input wire [  `HIC_ID_W-1:0] m0_rid,
    input wire                   m0_rlast,
    input wire                   m0_rvalid,
    input wire                   m0_rready,
    input wire [  `HIC_ID_W-1:0] m1_awid,
    input wire [`HIC_ADDR_W-1:0] m1_awaddr,
    input wire [ `HIC_LEN_W-1:0] m1_awlen,
    input wire [            2:0] m1_awsize,
    input wire [            1:0] m1_awburst,
    input wire                   m1_awlock,
    input wire [            3:0] m1_awcache,
    input wire [            2:0] m1_awprot,
    input wire [            3:0] m1_awqos,
    input wire                   m1_awvalid,
    input wire                   m1_awready,
    input wire [`HIC_DATA_W-1:0] m1_wdata,
    input wire [`HIC_STRB_W-1:0] m1_wstrb,
    input wire                   m1_wlast,
    input wire                   m1_wvalid,
    input wire                   m1_wready,
    input wire [  `HIC_ID_W-1:0] m1_bid,
    input wire                   m1_bvalid,
    input wire                   m1_bready,
    input wire [  `HIC_ID_W-1:0] m1_arid,
    input wire [`HIC_ADDR_W-1:0] m1_araddr,
    input wire [ `HIC_LEN_W-1:0] m1_arlen,
    input wire [            2:0] m1_arsize,
    input wire [            1:0] m1_arburst,
    input wire                   m1_arlock,
    input wire [            3:0] m1_arcache,
    input wire [            2:0] m1_arprot,
    input wire [            3:0] m1_arqos,
    input wire                   m1_arvalid,
    input wire                   m1_arready,
    input wire [  `HIC_ID_W-1:0] m1_rid,
    input wire                   m1_rlast,
    input wire                   m1_rvalid,
    input wire                   m1_rready,

    // issue stages
    input wire [1:0] ar_issue,
    input wire [1:0] aw_issue,
    input wire [3:0] ar_class,
    input wire [3:0] aw_class,
    input wire [7:0] ar_request,
    input wire [7:0] aw_request,
    input wire [3:0] ar_position,
    input wire [3:0] aw_position,

    // credit counters
    input wire [3*RD_COUNT_W-1:0] rd_outstanding0,
    input wire [3*RD_COUNT_W-1:0] rd_outstanding1,
    input wire [3*WR_COUNT_W-1:0] wr_outstanding0,
    input wire [3*WR_COUNT_W-1:0] wr_outstanding1,
    input wire [  RD_COUNT_W-1:0] rd_shared_used0,
    input wire [  RD_COUNT_W-1:0] rd_shared_used1,
    input wire [  WR_COUNT_W-1:0] wr_shared_used0,
    input wire [  WR_COUNT_W-1:0] wr_shared_used1
);

  localparam integer IdW = `HIC_ID_W;
  localparam integer Ids = 1 << IdW;
  localparam integer RdShared = RD_CREDITS - META_RD_RESERVE - MIG_RD_RESERVE;
  localparam integer WrShared = WR_CREDITS - META_WR_RESERVE - MIG_WR_RESERVE;
  localparam [`HIC_CLASS_W-1:0] Meta = `HIC_CLASS_META;
  localparam [`HIC_CLASS_W-1:0] Mig = `HIC_CLASS_MIG;

  localparam integer DemandIndex = 32'(`HIC_CLASS_DEMAND);
  localparam integer MetaIndex = 32'(`HIC_CLASS_META);
  localparam integer MigIndex = 32'(`HIC_CLASS_MIG);

  function automatic integer id_class(input logic [IdW-1:0] id);
    if (!id[IdW-1]) return DemandIndex;
    if (!id[IdW-2]) return MetaIndex;
    return MigIndex;
  endfunction

  function automatic logic [3:0] class_qos(input logic [IdW-1:0] id);
    if (!id[IdW-1]) return 4'h8;
    if (!id[IdW-2]) return 4'hC;
    return 4'h4;
  endfunction

  function automatic integer over(input integer count, input integer reserve);
    return (count > reserve) ? count - reserve : 0;
  endfunction

  // ----------------------------------------------------------------------------
  // Channels gathered by port
  // ----------------------------------------------------------------------------
  wire [1:0] arvalid = {m1_arvalid, m0_arvalid};
  wire [1:0] arready = {m1_arready, m0_arready};
  wire [1:0] awvalid = {m1_awvalid, m0_awvalid};
  wire [1:0] awready = {m1_awready, m0_awready};
  wire [1:0] wvalid = {m1_wvalid, m0_wvalid};
  wire [1:0] wready = {m1_wready, m0_wready};
  wire [1:0] wlast = {m1_wlast, m0_wlast};
  wire [1:0] rvalid = {m1_rvalid, m0_rvalid};
  wire [1:0] rready = {m1_rready, m0_rready};
  wire [1:0] rlast = {m1_rlast, m0_rlast};
  wire [1:0] bvalid = {m1_bvalid, m0_bvalid};
  wire [1:0] bready = {m1_bready, m0_bready};

  wire [IdW-1:0] arid[2];
  wire [IdW-1:0] awid[2];
  wire [IdW-1:0] rid[2];
  wire [IdW-1:0] bid[2];
  wire [`HIC_ADDR_W+IdW+4+`HIC_LEN_W+3+2+1+4+3-1:0] ar_payload[2];
  wire [`HIC_ADDR_W+IdW+4+`HIC_LEN_W+3+2+1+4+3-1:0] aw_payload[2];
  wire [`HIC_DATA_W+`HIC_STRB_W:0] w_payload[2];
  wire [`HIC_LEN_W+3+2+1+4+3-1:0] ar_fixed[2];
  wire [`HIC_LEN_W+3+2+1+4+3-1:0] aw_fixed[2];
  wire [`HIC_LEN_W+3+2+1+4+3-1:0] fixed_value = {
    {`HIC_LEN_W{1'b0}}, `HIC_SIZE_LINE, `HIC_BURST_INCR, 1'b0, 4'b0011, 3'b000
  };

  assign arid[0] = m0_arid;
  assign arid[1] = m1_arid;
  assign awid[0] = m0_awid;
  assign awid[1] = m1_awid;
  assign rid[0] = m0_rid;
  assign rid[1] = m1_rid;
  assign bid[0] = m0_bid;
  assign bid[1] = m1_bid;
  assign ar_fixed[0] = {m0_arlen, m0_arsize, m0_arburst, m0_arlock, m0_arcache, m0_arprot};
  assign ar_fixed[1] = {m1_arlen, m1_arsize, m1_arburst, m1_arlock, m1_arcache, m1_arprot};
  assign aw_fixed[0] = {m0_awlen, m0_awsize, m0_awburst, m0_awlock, m0_awcache, m0_awprot};
  assign aw_fixed[1] = {m1_awlen, m1_awsize, m1_awburst, m1_awlock, m1_awcache, m1_awprot};
  assign ar_payload[0] = {m0_araddr, m0_arid, m0_arqos, ar_fixed[0]};
  assign ar_payload[1] = {m1_araddr, m1_arid, m1_arqos, ar_fixed[1]};
  assign aw_payload[0] = {m0_awaddr, m0_awid, m0_awqos, aw_fixed[0]};
  assign aw_payload[1] = {m1_awaddr, m1_awid, m1_awqos, aw_fixed[1]};
  assign w_payload[0] = {m0_wlast, m0_wstrb, m0_wdata};
  assign w_payload[1] = {m1_wlast, m1_wstrb, m1_wdata};

  wire [3*RD_COUNT_W-1:0] rd_outstanding[2];
  wire [3*WR_COUNT_W-1:0] wr_outstanding[2];

  assign rd_outstanding[0] = rd_outstanding0;
  assign rd_outstanding[1] = rd_outstanding1;
  assign wr_outstanding[0] = wr_outstanding0;
  assign wr_outstanding[1] = wr_outstanding1;

  wire [1:0] ar_hs = arvalid & arready;
  wire [1:0] aw_hs = awvalid & awready;
  wire [1:0] w_hs = wvalid & wready;
  wire [1:0] r_hs = rvalid & rready;
  wire [1:0] b_hs = bvalid & bready;

  // ----------------------------------------------------------------------------
  // Observed outstanding transactions
  // ----------------------------------------------------------------------------
  logic [Ids-1:0] rd_open[2];
  logic [Ids-1:0] wr_open[2];
  integer rd_count[2][3];
  integer wr_count[2][3];
  integer w_behind[2];
  integer ar_meta_skips[2];
  integer aw_meta_skips[2];
  integer ar_mig_skips[2];
  integer aw_mig_skips[2];

  // change of the count of class c on port p this cycle
  function automatic integer rd_step(input bit p, input integer c);
    return ((ar_hs[p] && id_class(arid[p]) == c) ? 1 : 0) -
        ((r_hs[p] && id_class(rid[p]) == c) ? 1 : 0);
  endfunction

  function automatic integer wr_step(input bit p, input integer c);
    return ((aw_hs[p] && id_class(awid[p]) == c) ? 1 : 0) -
        ((b_hs[p] && id_class(bid[p]) == c) ? 1 : 0);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        rd_open[p] <= '0;
        wr_open[p] <= '0;
        w_behind[p] <= 0;
        ar_meta_skips[p] <= 0;
        aw_meta_skips[p] <= 0;
        ar_mig_skips[p] <= 0;
        aw_mig_skips[p] <= 0;
        for (int c = 0; c < 3; c++) begin
          rd_count[p][c] <= 0;
          wr_count[p][c] <= 0;
        end
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (ar_hs[p]) begin
          rd_open[p][arid[p]] <= 1'b1;
        end
        if (r_hs[p]) begin
          rd_open[p][rid[p]] <= 1'b0;
        end
        if (aw_hs[p]) begin
          wr_open[p][awid[p]] <= 1'b1;
        end
        if (b_hs[p]) begin
          wr_open[p][bid[p]] <= 1'b0;
        end
        for (int c = 0; c < 3; c++) begin
          rd_count[p][c] <= rd_count[p][c] + rd_step(p[0], c);
          wr_count[p][c] <= wr_count[p][c] + wr_step(p[0], c);
        end
        w_behind[p] <= w_behind[p] + (aw_hs[p] ? 1 : 0) - (w_hs[p] ? 1 : 0);
        if (!ar_request[4*p+MetaIndex] || (ar_issue[p] && ar_class[2*p+:2] == Meta)) begin
          ar_meta_skips[p] <= 0;
        end else if (ar_issue[p]) begin
          ar_meta_skips[p] <= ar_meta_skips[p] + 1;
        end
        if (!aw_request[4*p+MetaIndex] || (aw_issue[p] && aw_class[2*p+:2] == Meta)) begin
          aw_meta_skips[p] <= 0;
        end else if (aw_issue[p]) begin
          aw_meta_skips[p] <= aw_meta_skips[p] + 1;
        end
        if (!ar_request[4*p+MigIndex] || (ar_issue[p] && ar_class[2*p+:2] == Mig)) begin
          ar_mig_skips[p] <= 0;
        end else if (ar_issue[p]) begin
          ar_mig_skips[p] <= ar_mig_skips[p] + 1;
        end
        if (!aw_request[4*p+MigIndex] || (aw_issue[p] && aw_class[2*p+:2] == Mig)) begin
          aw_mig_skips[p] <= 0;
        end else if (aw_issue[p]) begin
          aw_mig_skips[p] <= aw_mig_skips[p] + 1;
        end
      end
    end
  end

  // Counts as the credit counters see them, where a loaded address that has
  // not yet handshaken already holds its credit
  function automatic integer rd_held(input bit p, input integer c);
    return rd_count[p][c] + ((arvalid[p] && id_class(arid[p]) == c) ? 1 : 0);
  endfunction

  function automatic integer wr_held(input bit p, input integer c);
    return wr_count[p][c] + ((awvalid[p] && id_class(awid[p]) == c) ? 1 : 0);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  // Internal readies and the valids of response beats are not gated in
  // reset, because their units are reset at the same edges. The readies of
  // the master ports keep every beat where it is.
  logic reset_held = 1'b0;
  wire  outputs_quiet = !(|arvalid) && !(|awvalid) && !(|wvalid) && !(|rready) && !(|bready) &&
      !(|wd_req);

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  reset_quiet :
  assert property (disable iff (1'b0) !rst_n && reset_held |-> outputs_quiet);

  // ----------------------------------------------------------------------------
  // Per master port
  // ----------------------------------------------------------------------------
  for (genvar p = 0; p < 2; p++) begin : g_port
    int rd_shared_observed;
    int wr_shared_observed;
    int rd_shared_counted;
    int wr_shared_counted;
    logic ar_waiting;
    logic aw_waiting;
    logic w_waiting;
    logic [$bits(ar_payload[0])-1:0] ar_held;
    logic [$bits(aw_payload[0])-1:0] aw_held;
    logic [$bits(w_payload[0])-1:0] w_held;

    // payload of a transfer left waiting in the previous cycle
    always_ff @(posedge clk) begin
      ar_waiting <= rst_n && arvalid[p] && !arready[p];
      aw_waiting <= rst_n && awvalid[p] && !awready[p];
      w_waiting <= rst_n && wvalid[p] && !wready[p];
      ar_held <= ar_payload[p];
      aw_held <= aw_payload[p];
      w_held <= w_payload[p];
    end

    always_comb begin
      rd_shared_observed = over(rd_held(p, 0), 0) + over(rd_held(p, 1), META_RD_RESERVE) +
          over(rd_held(p, 2), MIG_RD_RESERVE);
      wr_shared_observed = over(wr_held(p, 0), 0) + over(wr_held(p, 1), META_WR_RESERVE) +
          over(wr_held(p, 2), MIG_WR_RESERVE);
      rd_shared_counted = (p == 0) ? int'(rd_shared_used0) : int'(rd_shared_used1);
      wr_shared_counted = (p == 0) ? int'(wr_shared_used0) : int'(wr_shared_used1);
    end

    // handshake stability
    ar_stable :
    assert property (ar_waiting |-> arvalid[p] && ar_payload[p] == ar_held);
    aw_stable :
    assert property (aw_waiting |-> awvalid[p] && aw_payload[p] == aw_held);
    w_stable :
    assert property (w_waiting |-> wvalid[p] && w_payload[p] == w_held);

    // single-beat attributes
    ar_fixed_attr :
    assert property (arvalid[p] |-> ar_fixed[p] == fixed_value);
    aw_fixed_attr :
    assert property (awvalid[p] |-> aw_fixed[p] == fixed_value);
    w_single_beat :
    assert property (wvalid[p] |-> wlast[p]);
    r_single_beat :
    assert property (r_hs[p] |-> rlast[p]);

    // a W beat belongs to an address already presented
    w_after_aw :
    assert property (w_hs[p] |-> w_behind[p] + (awvalid[p] ? 1 : 0) > 0);
    w_never_ahead :
    assert property (w_behind[p] + (awvalid[p] ? 1 : 0) >= 0);

    // IDs
    ar_id_unique :
    assert property (ar_hs[p] |-> !rd_open[0][arid[p]] && !rd_open[1][arid[p]]);
    aw_id_unique :
    assert property (aw_hs[p] |-> !wr_open[0][awid[p]] && !wr_open[1][awid[p]]);
    r_id_open :
    assert property (r_hs[p] |-> rd_open[p][rid[p]]);
    b_id_open :
    assert property (b_hs[p] |-> wr_open[p][bid[p]]);
    // traffic class in AxQOS
    ar_class_qos :
    assert property (arvalid[p] |-> (p == 0 ? m0_arqos : m1_arqos) == class_qos(arid[p]));
    aw_class_qos :
    assert property (awvalid[p] |-> (p == 0 ? m0_awqos : m1_awqos) == class_qos(awid[p]));

    // credits within their budgets
    rd_total_limit :
    assert property (rd_held(p, 0) + rd_held(p, 1) + rd_held(p, 2) <= RD_CREDITS);
    wr_total_limit :
    assert property (wr_held(p, 0) + wr_held(p, 1) + wr_held(p, 2) <= WR_CREDITS);
    rd_shared_limit :
    assert property (rd_shared_observed <= RdShared);
    wr_shared_limit :
    assert property (wr_shared_observed <= WrShared);
    rd_shared_match :
    assert property (rd_shared_counted == rd_shared_observed);
    wr_shared_match :
    assert property (wr_shared_counted == wr_shared_observed);
    rd_demand_match :
    assert property (int'(rd_outstanding[p][0+:RD_COUNT_W]) == rd_held(p, 0));
    rd_meta_match :
    assert property (int'(rd_outstanding[p][RD_COUNT_W+:RD_COUNT_W]) == rd_held(p, 1));
    wr_demand_match :
    assert property (int'(wr_outstanding[p][0+:WR_COUNT_W]) == wr_held(p, 0));
    wr_meta_match :
    assert property (int'(wr_outstanding[p][WR_COUNT_W+:WR_COUNT_W]) == wr_held(p, 1));
    rd_mig_match :
    assert property (int'(rd_outstanding[p][2*RD_COUNT_W+:RD_COUNT_W]) == rd_held(p, 2));
    wr_mig_match :
    assert property (int'(wr_outstanding[p][2*WR_COUNT_W+:WR_COUNT_W]) == wr_held(p, 2));

    // metadata share: granted within four issues while it waits with a credit
    ar_meta_share :
    assert property (ar_meta_skips[p] <= 3);
    aw_meta_share :
    assert property (aw_meta_skips[p] <= 3);

    // migration share: one issue in four while it waits with a credit
    ar_mig_share :
    assert property (ar_mig_skips[p] <= 3);
    aw_mig_share :
    assert property (aw_mig_skips[p] <= 3);
    // migration also takes the metadata slot that metadata leaves
    ar_mig_slot :
    assert property (ar_issue[p] && ar_request[4*p+DemandIndex] && ar_request[4*p+MigIndex] |->
        ((ar_class[2*p+:2] == Mig) == ((ar_position[2*p+:2] == 2'd1) ||
         ((ar_position[2*p+:2] == 2'd3) && !ar_request[4*p+MetaIndex]))));
    aw_mig_slot :
    assert property (aw_issue[p] && aw_request[4*p+DemandIndex] && aw_request[4*p+MigIndex] |->
        ((aw_class[2*p+:2] == Mig) == ((aw_position[2*p+:2] == 2'd1) ||
         ((aw_position[2*p+:2] == 2'd3) && !aw_request[4*p+MetaIndex]))));
    ar_work_conserving :
    assert property ((|ar_request[4*p+:4]) && (!arvalid[p] || arready[p]) |-> ar_issue[p]);
    ar_issue_eligible :
    assert property (ar_issue[p] |-> ar_request[4*p+int'(ar_class[2*p+:2])]);
    aw_issue_eligible :
    assert property (aw_issue[p] |-> aw_request[4*p+int'(aw_class[2*p+:2])]);

    // demand goes first outside the metadata slot, and never in it while
    // metadata has a request
    ar_meta_slot :
    assert property (ar_issue[p] && ar_request[4*p+DemandIndex] && ar_request[4*p+MetaIndex] |->
        ((ar_class[2*p+:2] == Meta) == (ar_position[2*p+:2] == 2'd3)));
    aw_meta_slot :
    assert property (aw_issue[p] && aw_request[4*p+DemandIndex] && aw_request[4*p+MetaIndex] |->
        ((aw_class[2*p+:2] == Meta) == (aw_position[2*p+:2] == 2'd3)));
  end

  // ----------------------------------------------------------------------------
  // W data fetch and line buffers
  // ----------------------------------------------------------------------------
  localparam int WOutCountW = $clog2(W_OUT_DEPTH + 1);
  localparam int WQueueCountW = $clog2(W_QUEUE_DEPTH + 1);

  // one read of each buffer a cycle
  fetch_sources_distinct :
  assert property (&fetch_go |-> fetch_source[1:0] != fetch_source[3:2]);

  // a request takes a free slot, and a read gives back a held one
  meta_take_free :
  assert property (mw_valid && mw_ready |-> meta_free[meta_slot]);
  mig_take_free :
  assert property (gw_valid && gw_ready |-> mig_free[mig_slot]);
  meta_give_held :
  assert property (meta_release |-> !meta_free[meta_release_index]);
  mig_give_held :
  assert property (mig_release |-> !mig_free[mig_release_index]);

  // W queues within their depth, and a fetch in flight always finds room in
  // the W output FIFO
  for (genvar p = 0; p < 2; p++) begin : g_w
    w_queue_bound :
    assert property (int'(w_queue_count[p*WQueueCountW+:WQueueCountW]) <= W_QUEUE_DEPTH);
    w_out_room :
    assert property (w_out_pending[p] |-> !w_out_full[p]);
    w_out_bound :
    assert property (int'(w_out_count[p*WOutCountW+:WOutCountW]) + (w_out_pending[p] ? 1 : 0) <=
        W_OUT_DEPTH);
  end

  // ----------------------------------------------------------------------------
  // Response routing
  // ----------------------------------------------------------------------------
  rd_return_count :
  assert property ($countones(
      r_hs
  ) == $countones(
      rr_valid
  ) + (mrr_valid ? 1 : 0) + (grr_valid ? 1 : 0));
  wr_return_count :
  assert property ($countones(
      b_hs
  ) == $countones(
      br_valid
  ) + (mbr_valid ? 1 : 0) + (gbr_valid ? 1 : 0));

endmodule

`ifndef HIC_GLS_ARB
bind hic_arb hic_arb_chk #(
    .RD_CREDITS     (RD_CREDITS),
    .WR_CREDITS     (WR_CREDITS),
    .META_RD_RESERVE(META_RD_RESERVE),
    .META_WR_RESERVE(META_WR_RESERVE),
    .MIG_RD_RESERVE (MIG_RD_RESERVE),
    .MIG_WR_RESERVE (MIG_WR_RESERVE),
    .LINE_SLOTS     (LINE_SLOTS)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dq_ready          (dq_ready),
    .mr_ready          (mr_ready),
    .mw_valid          (mw_valid),
    .mw_ready          (mw_ready),
    .mrr_valid         (mrr_valid),
    .mbr_valid         (mbr_valid),
    .gr_ready          (gr_ready),
    .gw_valid          (gw_valid),
    .gw_ready          (gw_ready),
    .grr_valid         (grr_valid),
    .gbr_valid         (gbr_valid),
    .rr_valid          (rr_valid),
    .br_valid          (br_valid),
    .wd_req            (wd_req),
    .fetch_go          ({fetch_go1, fetch_go0}),
    .fetch_source      ({w_source1, w_source0}),
    .meta_free         (meta_free_reg),
    .mig_free          (mig_free_reg),
    .meta_slot         (meta_slot),
    .mig_slot          (mig_slot),
    .meta_release      (meta_release_reg),
    .mig_release       (mig_release_reg),
    .meta_release_index(meta_release_index_reg),
    .mig_release_index (mig_release_index_reg),
    .w_out_full        ({u_port1.w_out_full, u_port0.w_out_full}),
    .w_out_pending     ({u_port1.fetch_pending_reg, u_port0.fetch_pending_reg}),
    .w_out_count       ({u_port1.w_out_count, u_port0.w_out_count}),
    .w_queue_count     ({u_port1.w_queue_count, u_port0.w_queue_count}),
    .m0_awid           (m0_awid),
    .m0_awaddr         (m0_awaddr),
    .m0_awlen          (m0_awlen),
    .m0_awsize         (m0_awsize),
    .m0_awburst        (m0_awburst),
    .m0_awlock         (m0_awlock),
    .m0_awcache        (m0_awcache),
    .m0_awprot         (m0_awprot),
    .m0_awqos          (m0_awqos),
    .m0_awvalid        (m0_awvalid),
    .m0_awready        (m0_awready),
    .m0_wdata          (m0_wdata),
    .m0_wstrb          (m0_wstrb),
    .m0_wlast          (m0_wlast),
    .m0_wvalid         (m0_wvalid),
    .m0_wready         (m0_wready),
    .m0_bid            (m0_bid),
    .m0_bvalid         (m0_bvalid),
    .m0_bready         (m0_bready),
    .m0_arid           (m0_arid),
    .m0_araddr         (m0_araddr),
    .m0_arlen          (m0_arlen),
    .m0_arsize         (m0_arsize),
    .m0_arburst        (m0_arburst),
    .m0_arlock         (m0_arlock),
    .m0_arcache        (m0_arcache),
    .m0_arprot         (m0_arprot),
    .m0_arqos          (m0_arqos),
    .m0_arvalid        (m0_arvalid),
    .m0_arready        (m0_arready),
    .m0_rid            (m0_rid),
    .m0_rlast          (m0_rlast),
    .m0_rvalid         (m0_rvalid),
    .m0_rready         (m0_rready),
    .m1_awid           (m1_awid),
    .m1_awaddr         (m1_awaddr),
    .m1_awlen          (m1_awlen),
    .m1_awsize         (m1_awsize),
    .m1_awburst        (m1_awburst),
    .m1_awlock         (m1_awlock),
    .m1_awcache        (m1_awcache),
    .m1_awprot         (m1_awprot),
    .m1_awqos          (m1_awqos),
    .m1_awvalid        (m1_awvalid),
    .m1_awready        (m1_awready),
    .m1_wdata          (m1_wdata),
    .m1_wstrb          (m1_wstrb),
    .m1_wlast          (m1_wlast),
    .m1_wvalid         (m1_wvalid),
    .m1_wready         (m1_wready),
    .m1_bid            (m1_bid),
    .m1_bvalid         (m1_bvalid),
    .m1_bready         (m1_bready),
    .m1_arid           (m1_arid),
    .m1_araddr         (m1_araddr),
    .m1_arlen          (m1_arlen),
    .m1_arsize         (m1_arsize),
    .m1_arburst        (m1_arburst),
    .m1_arlock         (m1_arlock),
    .m1_arcache        (m1_arcache),
    .m1_arprot         (m1_arprot),
    .m1_arqos          (m1_arqos),
    .m1_arvalid        (m1_arvalid),
    .m1_arready        (m1_arready),
    .m1_rid            (m1_rid),
    .m1_rlast          (m1_rlast),
    .m1_rvalid         (m1_rvalid),
    .m1_rready         (m1_rready),
    .ar_issue          ({u_port1.ar_issue, u_port0.ar_issue}),
    .aw_issue          ({u_port1.aw_issue, u_port0.aw_issue}),
    .ar_class          ({u_port1.ar_class, u_port0.ar_class}),
    .aw_class          ({u_port1.aw_class, u_port0.aw_class}),
    .ar_request        ({u_port1.ar_request, u_port0.ar_request}),
    .aw_request        ({u_port1.aw_request, u_port0.aw_request}),
    .ar_position       ({u_port1.ar_position_reg, u_port0.ar_position_reg}),
    .aw_position       ({u_port1.aw_position_reg, u_port0.aw_position_reg}),
    .rd_outstanding0   (u_port0.rd_outstanding),
    .rd_outstanding1   (u_port1.rd_outstanding),
    .wr_outstanding0   (u_port0.wr_outstanding),
    .wr_outstanding1   (u_port1.wr_outstanding),
    .rd_shared_used0   (u_port0.rd_shared_used),
    .rd_shared_used1   (u_port1.rd_shared_used),
    .wr_shared_used0   (u_port0.wr_shared_used),
    .wr_shared_used1   (u_port1.wr_shared_used)
);
`endif
