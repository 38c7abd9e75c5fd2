// ============================================================================
// hic_arb.v : downstream classes onto the two DDR master ports
// ============================================================================

`include "hic_defs.vh"

module hic_arb #(
    parameter integer RD_CREDITS      = 64,
    parameter integer WR_CREDITS      = 48,
    parameter integer META_RD_RESERVE = 4,
    parameter integer META_WR_RESERVE = 4,
    parameter integer MIG_RD_RESERVE  = 4,
    parameter integer MIG_WR_RESERVE  = 4,
    parameter integer LINE_SLOTS      = 16
) (
    input wire clk,
    input wire rst_n,

    // demand queue
    input  wire [            `HIC_MC_BANKS-1:0] dq_valid,
    input  wire [            `HIC_MC_BANKS-1:0] dq_write,
    input  wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] dq_addr,
    input  wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] dq_tag,
    output wire [            `HIC_MC_BANKS-1:0] dq_ready,

    // metadata requests
    input  wire                   mr_valid,
    output wire                   mr_ready,
    input  wire [`HIC_LINE_W-1:0] mr_addr,
    input  wire [`HIC_DSRC_W-1:0] mr_src,
    input  wire                   mw_valid,
    output wire                   mw_ready,
    input  wire [`HIC_LINE_W-1:0] mw_addr,
    input  wire [`HIC_DSRC_W-1:0] mw_src,
    input  wire [`HIC_DATA_W-1:0] mw_data,
    input  wire [`HIC_STRB_W-1:0] mw_strb,

    // metadata responses
    output wire                   mrr_valid,
    output wire [`HIC_DSRC_W-1:0] mrr_src,
    output wire [`HIC_DATA_W-1:0] mrr_data,
    output wire [            1:0] mrr_resp,
    output wire                   mbr_valid,
    output wire [`HIC_DSRC_W-1:0] mbr_src,
    output wire [            1:0] mbr_resp,

    // migration requests
    input  wire                   gr_valid,
    output wire                   gr_ready,
    input  wire [`HIC_LINE_W-1:0] gr_addr,
    input  wire [`HIC_SLOT_W-1:0] gr_slot,
    input  wire                   gw_valid,
    output wire                   gw_ready,
    input  wire [`HIC_LINE_W-1:0] gw_addr,
    input  wire [`HIC_SLOT_W-1:0] gw_slot,
    input  wire [`HIC_DATA_W-1:0] gw_data,
    input  wire [`HIC_STRB_W-1:0] gw_strb,

    // migration responses
    output wire                   grr_valid,
    output wire [`HIC_SLOT_W-1:0] grr_slot,
    output wire [`HIC_DATA_W-1:0] grr_data,
    output wire [            1:0] grr_resp,
    output wire                   gbr_valid,
    output wire [`HIC_SLOT_W-1:0] gbr_slot,
    output wire [            1:0] gbr_resp,

    // demand returns
    output wire [               1:0] rr_valid,
    output wire [ 2*`HIC_SLOT_W-1:0] rr_slot,
    output wire [ 2*`HIC_DATA_W-1:0] rr_data,
    output wire [               3:0] rr_resp,
    output wire [               1:0] br_valid,
    output wire [2*`HIC_WSLOT_W-1:0] br_slot,
    output wire [               3:0] br_resp,

    // write data fetch
    output wire [               1:0] wd_req,
    output wire [2*`HIC_WSLOT_W-1:0] wd_slot,
    input  wire [ 2*`HIC_DATA_W-1:0] wd_data,
    input  wire [ 2*`HIC_STRB_W-1:0] wd_strb,

    // DDR port 0
    output wire [  `HIC_ID_W-1:0] m0_awid,
    output wire [`HIC_ADDR_W-1:0] m0_awaddr,
    output wire [ `HIC_LEN_W-1:0] m0_awlen,
    output wire [            2:0] m0_awsize,
    output wire [            1:0] m0_awburst,
    output wire                   m0_awlock,
    output wire [            3:0] m0_awcache,
    output wire [            2:0] m0_awprot,
    output wire [            3:0] m0_awqos,
    output wire                   m0_awvalid,
    input  wire                   m0_awready,
    output wire [`HIC_DATA_W-1:0] m0_wdata,
    output wire [`HIC_STRB_W-1:0] m0_wstrb,
    output wire                   m0_wlast,
    output wire                   m0_wvalid,
    input  wire                   m0_wready,
    input  wire [  `HIC_ID_W-1:0] m0_bid,
    input  wire [            1:0] m0_bresp,
    input  wire                   m0_bvalid,
    output wire                   m0_bready,
    output wire [  `HIC_ID_W-1:0] m0_arid,
    output wire [`HIC_ADDR_W-1:0] m0_araddr,
    output wire [ `HIC_LEN_W-1:0] m0_arlen,
    output wire [            2:0] m0_arsize,
    output wire [            1:0] m0_arburst,
    output wire                   m0_arlock,
    output wire [            3:0] m0_arcache,
    output wire [            2:0] m0_arprot,
    output wire [            3:0] m0_arqos,
    output wire                   m0_arvalid,
    input  wire                   m0_arready,
    input  wire [  `HIC_ID_W-1:0] m0_rid,
    input  wire [`HIC_DATA_W-1:0] m0_rdata,
    input  wire [            1:0] m0_rresp,
    input  wire                   m0_rlast,
    input  wire                   m0_rvalid,
    output wire                   m0_rready,

    // DDR port 1
    output wire [  `HIC_ID_W-1:0] m1_awid,
    output wire [`HIC_ADDR_W-1:0] m1_awaddr,
    output wire [ `HIC_LEN_W-1:0] m1_awlen,
    output wire [            2:0] m1_awsize,
    output wire [            1:0] m1_awburst,
    output wire                   m1_awlock,
    output wire [            3:0] m1_awcache,
    output wire [            2:0] m1_awprot,
    output wire [            3:0] m1_awqos,
    output wire                   m1_awvalid,
    input  wire                   m1_awready,
    output wire [`HIC_DATA_W-1:0] m1_wdata,
    output wire [`HIC_STRB_W-1:0] m1_wstrb,
    output wire                   m1_wlast,
    output wire                   m1_wvalid,
    input  wire                   m1_wready,
    input  wire [  `HIC_ID_W-1:0] m1_bid,
    input  wire [            1:0] m1_bresp,
    input  wire                   m1_bvalid,
    output wire                   m1_bready,
    output wire [  `HIC_ID_W-1:0] m1_arid,
    output wire [`HIC_ADDR_W-1:0] m1_araddr,
    output wire [ `HIC_LEN_W-1:0] m1_arlen,
    output wire [            2:0] m1_arsize,
    output wire [            1:0] m1_arburst,
    output wire                   m1_arlock,
    output wire [            3:0] m1_arcache,
    output wire [            2:0] m1_arprot,
    output wire [            3:0] m1_arqos,
    output wire                   m1_arvalid,
    input  wire                   m1_arready,
    input  wire [  `HIC_ID_W-1:0] m1_rid,
    input  wire [`HIC_DATA_W-1:0] m1_rdata,
    input  wire [            1:0] m1_rresp,
    input  wire                   m1_rlast,
    input  wire                   m1_rvalid,
    output wire                   m1_rready
);

  localparam integer Lanes = `HIC_MC_BANKS;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer IdW = `HIC_ID_W;
  localparam integer ClassW = `HIC_CLASS_W;
  localparam integer SlotW = `HIC_WSLOT_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer StrbW = `HIC_STRB_W;
  localparam integer LineIndexW = $clog2(LINE_SLOTS);

  localparam integer Classes = 3;

  // Master port of a DRAM line
  localparam [LineW-1:0] PortHash = 34'h0_0000_0041;

  // Fixed downstream attributes
  localparam [`HIC_LEN_W-1:0] BeatLen = {`HIC_LEN_W{1'b0}};
  localparam [3:0] CacheAttr = 4'b0011;
  localparam [2:0] ProtAttr = 3'b000;

  // Class of a downstream ID
  function automatic [ClassW-1:0] id_class(input [IdW-1:0] id);
    begin
      if (!id[IdW-1]) begin
        id_class = `HIC_CLASS_DEMAND;
      end else if (!id[IdW-2]) begin
        id_class = `HIC_CLASS_META;
      end else begin
        id_class = `HIC_CLASS_MIG;
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Demand lanes to master ports
  // ----------------------------------------------------------------------------
  wire [Lanes-1:0] lane_port;
  wire [Lanes-1:0] lane_room0;
  wire [Lanes-1:0] lane_room1;

  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
      assign lane_port[lane] = ^(dq_addr[lane*LineW+:LineW] & PortHash);
    end
  endgenerate

  wire [Lanes-1:0] lane_rd0 = dq_valid & ~dq_write & ~lane_port;
  wire [Lanes-1:0] lane_wr0 = dq_valid & dq_write & ~lane_port;
  wire [Lanes-1:0] lane_rd1 = dq_valid & ~dq_write & lane_port;
  wire [Lanes-1:0] lane_wr1 = dq_valid & dq_write & lane_port;

  assign dq_ready = lane_room0 & lane_room1;

  // ----------------------------------------------------------------------------
  // Metadata requests to master ports
  // ----------------------------------------------------------------------------
  wire meta_rd_port = ^(mr_addr & PortHash);
  wire meta_wr_port = ^(mw_addr & PortHash);
  wire meta_rd_full0;
  wire meta_rd_full1;
  wire meta_wr_full0;
  wire meta_wr_full1;

  wire meta_slot_found;
  wire [LineIndexW-1:0] meta_slot;

  assign mr_ready = !(meta_rd_port ? meta_rd_full1 : meta_rd_full0);
  assign mw_ready = meta_slot_found && !(meta_wr_port ? meta_wr_full1 : meta_wr_full0);

  wire meta_rd_push = mr_valid && mr_ready;
  wire meta_wr_push = mw_valid && mw_ready;

  // ----------------------------------------------------------------------------
  // Migration requests to master ports
  // ----------------------------------------------------------------------------
  wire mig_rd_port = ^(gr_addr & PortHash);
  wire mig_wr_port = ^(gw_addr & PortHash);
  wire mig_rd_full0;
  wire mig_rd_full1;
  wire mig_wr_full0;
  wire mig_wr_full1;

  wire mig_slot_found;
  wire [LineIndexW-1:0] mig_slot;

  assign gr_ready = !(mig_rd_port ? mig_rd_full1 : mig_rd_full0);
  assign gw_ready = mig_slot_found && !(mig_wr_port ? mig_wr_full1 : mig_wr_full0);

  wire mig_rd_push = gr_valid && gr_ready;
  wire mig_wr_push = gw_valid && gw_ready;

  // ----------------------------------------------------------------------------
  // W data fetch
  // ----------------------------------------------------------------------------
  // Each buffer has one read a cycle: the write buffer of each host port and
  // the line buffer of each class. When the W queue heads of both master
  // ports name the same buffer, the two ports take turns.
  localparam [1:0] SourceHost0 = 2'd0;
  localparam [1:0] SourceHost1 = 2'd1;
  localparam [1:0] SourceMeta = 2'd2;
  localparam [1:0] SourceMig = 2'd3;

  wire             w_want0;
  wire             w_want1;
  wire [      1:0] w_source0;
  wire [      1:0] w_source1;
  wire [SlotW-1:0] w_index0;
  wire [SlotW-1:0] w_index1;
  reg              w_turn_reg;

  wire             w_clash = w_want0 && w_want1 && (w_source0 == w_source1);
  wire             fetch_go0 = w_want0 && (!w_clash || !w_turn_reg);
  wire             fetch_go1 = w_want1 && (!w_clash || w_turn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      w_turn_reg <= 1'b0;
    end else if (w_clash) begin
      w_turn_reg <= !w_turn_reg;
    end
  end

  wire [3:0] read_by0 = {4{fetch_go0}} & (4'b0001 << w_source0);
  wire [3:0] read_by1 = {4{fetch_go1}} & (4'b0001 << w_source1);

  assign wd_req = read_by0[1:0] | read_by1[1:0];
  assign wd_slot = {
    read_by1[SourceHost1] ? w_index1 : w_index0, read_by1[SourceHost0] ? w_index1 : w_index0
  };

  wire meta_read = read_by0[SourceMeta] || read_by1[SourceMeta];
  wire mig_read = read_by0[SourceMig] || read_by1[SourceMig];
  wire [LineIndexW-1:0] meta_read_index = read_by1[SourceMeta] ? w_index1[LineIndexW-1:0] :
      w_index0[LineIndexW-1:0];
  wire [LineIndexW-1:0] mig_read_index = read_by1[SourceMig] ? w_index1[LineIndexW-1:0] :
      w_index0[LineIndexW-1:0];

  // ----------------------------------------------------------------------------
  // Line buffers
  // ----------------------------------------------------------------------------
  // A metadata or migration line is written once, at its request, and read
  // once, when its W beat is fetched. Its slot is free again in the cycle
  // after the read, when the data has reached the W output FIFO.
  wire [StrbW+DataW-1:0] meta_line;
  wire [StrbW+DataW-1:0] mig_line;
  reg [LINE_SLOTS-1:0] meta_free_reg;
  reg [LINE_SLOTS-1:0] mig_free_reg;
  reg meta_release_reg;
  reg mig_release_reg;
  reg [LineIndexW-1:0] meta_release_index_reg;
  reg [LineIndexW-1:0] mig_release_index_reg;

  wire [ LINE_SLOTS-1:0] meta_take = meta_wr_push ? ({{(LINE_SLOTS - 1) {1'b0}}, 1'b1} << meta_slot) :
      {LINE_SLOTS{1'b0}};
  wire [ LINE_SLOTS-1:0] mig_take = mig_wr_push ? ({{(LINE_SLOTS - 1) {1'b0}}, 1'b1} << mig_slot) :
      {LINE_SLOTS{1'b0}};
  wire [ LINE_SLOTS-1:0] meta_give = meta_release_reg ?
      ({{(LINE_SLOTS - 1) {1'b0}}, 1'b1} << meta_release_index_reg) : {LINE_SLOTS{1'b0}};
  wire [ LINE_SLOTS-1:0] mig_give = mig_release_reg ?
      ({{(LINE_SLOTS - 1) {1'b0}}, 1'b1} << mig_release_index_reg) : {LINE_SLOTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_free_reg    <= {LINE_SLOTS{1'b1}};
      mig_free_reg     <= {LINE_SLOTS{1'b1}};
      meta_release_reg <= 1'b0;
      mig_release_reg  <= 1'b0;
    end else begin
      meta_free_reg    <= (meta_free_reg | meta_give) & ~meta_take;
      mig_free_reg     <= (mig_free_reg | mig_give) & ~mig_take;
      meta_release_reg <= meta_read;
      mig_release_reg  <= mig_read;
    end
  end

  always @(posedge clk) begin
    if (meta_read) begin
      meta_release_index_reg <= meta_read_index;
    end
    if (mig_read) begin
      mig_release_index_reg <= mig_read_index;
    end
  end

  hic_prio_enc #(
      .N(LINE_SLOTS),
      .W(LineIndexW)
  ) u_meta_slot (
      .in   (meta_free_reg),
      .found(meta_slot_found),
      .index(meta_slot)
  );

  hic_prio_enc #(
      .N(LINE_SLOTS),
      .W(LineIndexW)
  ) u_mig_slot (
      .in   (mig_free_reg),
      .found(mig_slot_found),
      .index(mig_slot)
  );

  hic_ram_1r1w #(
      .WIDTH(StrbW + DataW),
      .DEPTH(LINE_SLOTS)
  ) u_meta_lines (
      .clk  (clk),
      .wen  (meta_wr_push),
      .waddr(meta_slot),
      .wdata({mw_strb, mw_data}),
      .ren  (meta_read),
      .raddr(meta_read_index),
      .rdata(meta_line)
  );

  hic_ram_1r1w #(
      .WIDTH(StrbW + DataW),
      .DEPTH(LINE_SLOTS)
  ) u_mig_lines (
      .clk  (clk),
      .wen  (mig_wr_push),
      .waddr(mig_slot),
      .wdata({gw_strb, gw_data}),
      .ren  (mig_read),
      .raddr(mig_read_index),
      .rdata(mig_line)
  );

  // ----------------------------------------------------------------------------
  // Read return routing
  // ----------------------------------------------------------------------------
  // A demand line returns on the lane of its host port, a metadata line on
  // mrr and a migration line on grr. When both master ports target one of
  // them, one port waits.
  reg r_turn_reg;
  wire r_demand0 = m0_rvalid && !m0_rid[IdW-1];
  wire r_demand1 = m1_rvalid && !m1_rid[IdW-1];
  wire r_meta0 = m0_rvalid && (m0_rid[IdW-1-:2] == `HIC_DID_META);
  wire r_meta1 = m1_rvalid && (m1_rid[IdW-1-:2] == `HIC_DID_META);
  wire r_mig0 = m0_rvalid && (m0_rid[IdW-1-:2] == `HIC_DID_MIG);
  wire r_mig1 = m1_rvalid && (m1_rid[IdW-1-:2] == `HIC_DID_MIG);
  wire r_clash = (r_demand0 && r_demand1 && (m0_rid[`HIC_TAG_PORT-1] == m1_rid[`HIC_TAG_PORT-1])) ||
      (r_meta0 && r_meta1) || (r_mig0 && r_mig1);
  wire r_pass0 = !r_clash || !r_turn_reg;
  wire r_pass1 = !r_clash || r_turn_reg;
  wire r_host0 = m0_rid[IdW-2];
  wire r_host1 = m1_rid[IdW-2];

  // Only the ready of the block's port is gated. The internal valids below
  // can rise in reset from a response beat, but every receiver is in reset.
  assign m0_rready = rst_n && r_pass0;
  assign m1_rready = rst_n && r_pass1;

  // A demand lane is valid when either port returns to it, because one of two
  // clashing ports always passes, so the ID compare of the clash stays off
  // rr_valid. The slot select is formed apart from the data select, so the
  // buffer tree of the 512 data bits stays off rr_slot. Both selects name the
  // passing port whenever the lane is valid.
  wire [1:0] rr_lane0 = {2{r_demand0}} & {r_host0, !r_host0};
  wire [1:0] rr_lane1 = {2{r_demand1}} & {r_host1, !r_host1};
  wire [1:0] rr_from1 = rr_lane1 & (~rr_lane0 | {2{r_turn_reg}});
  wire [1:0] rr_slot_from0 = rr_lane0 & (~rr_lane1 | {2{!r_turn_reg}});

  assign rr_valid = rr_lane0 | rr_lane1;
  assign rr_slot = {
    rr_slot_from0[1] ? m0_rid[`HIC_SLOT_W-1:0] : m1_rid[`HIC_SLOT_W-1:0],
    rr_slot_from0[0] ? m0_rid[`HIC_SLOT_W-1:0] : m1_rid[`HIC_SLOT_W-1:0]
  };
  assign rr_data = {rr_from1[1] ? m1_rdata : m0_rdata, rr_from1[0] ? m1_rdata : m0_rdata};
  assign rr_resp = {rr_from1[1] ? m1_rresp : m0_rresp, rr_from1[0] ? m1_rresp : m0_rresp};

  wire mrr_from1 = r_meta1 && r_pass1;
  assign mrr_valid = (r_meta0 && r_pass0) || mrr_from1;
  assign mrr_src   = mrr_from1 ? m1_rid[`HIC_DSRC_W-1:0] : m0_rid[`HIC_DSRC_W-1:0];
  assign mrr_data  = mrr_from1 ? m1_rdata : m0_rdata;
  assign mrr_resp  = mrr_from1 ? m1_rresp : m0_rresp;

  wire grr_from1 = r_mig1 && r_pass1;
  assign grr_valid = (r_mig0 && r_pass0) || grr_from1;
  assign grr_slot  = grr_from1 ? m1_rid[`HIC_SLOT_W-1:0] : m0_rid[`HIC_SLOT_W-1:0];
  assign grr_data  = grr_from1 ? m1_rdata : m0_rdata;
  assign grr_resp  = grr_from1 ? m1_rresp : m0_rresp;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_turn_reg <= 1'b0;
    end else if (r_clash) begin
      r_turn_reg <= !r_turn_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Write response routing
  // ----------------------------------------------------------------------------
  reg b_turn_reg;
  wire b_demand0 = m0_bvalid && !m0_bid[IdW-1];
  wire b_demand1 = m1_bvalid && !m1_bid[IdW-1];
  wire b_meta0 = m0_bvalid && (m0_bid[IdW-1-:2] == `HIC_DID_META);
  wire b_meta1 = m1_bvalid && (m1_bid[IdW-1-:2] == `HIC_DID_META);
  wire b_mig0 = m0_bvalid && (m0_bid[IdW-1-:2] == `HIC_DID_MIG);
  wire b_mig1 = m1_bvalid && (m1_bid[IdW-1-:2] == `HIC_DID_MIG);
  wire b_clash = (b_demand0 && b_demand1 && (m0_bid[IdW-2] == m1_bid[IdW-2])) ||
      (b_meta0 && b_meta1) || (b_mig0 && b_mig1);
  wire b_pass0 = !b_clash || !b_turn_reg;
  wire b_pass1 = !b_clash || b_turn_reg;
  wire b_host0 = m0_bid[IdW-2];
  wire b_host1 = m1_bid[IdW-2];

  wire [1:0] br_from0 = {2{b_demand0 && b_pass0}} & {b_host0, !b_host0};
  wire [1:0] br_from1 = {2{b_demand1 && b_pass1}} & {b_host1, !b_host1};

  assign m0_bready = rst_n && b_pass0;
  assign m1_bready = rst_n && b_pass1;

  assign br_valid = br_from0 | br_from1;
  assign br_slot = {
    br_from1[1] ? m1_bid[`HIC_WSLOT_W-1:0] : m0_bid[`HIC_WSLOT_W-1:0],
    br_from1[0] ? m1_bid[`HIC_WSLOT_W-1:0] : m0_bid[`HIC_WSLOT_W-1:0]
  };
  assign br_resp = {br_from1[1] ? m1_bresp : m0_bresp, br_from1[0] ? m1_bresp : m0_bresp};

  wire mbr_from1 = b_meta1 && b_pass1;
  assign mbr_valid = (b_meta0 && b_pass0) || mbr_from1;
  assign mbr_src   = mbr_from1 ? m1_bid[`HIC_DSRC_W-1:0] : m0_bid[`HIC_DSRC_W-1:0];
  assign mbr_resp  = mbr_from1 ? m1_bresp : m0_bresp;

  wire gbr_from1 = b_mig1 && b_pass1;
  assign gbr_valid = (b_mig0 && b_pass0) || gbr_from1;
  assign gbr_slot  = gbr_from1 ? m1_bid[`HIC_SLOT_W-1:0] : m0_bid[`HIC_SLOT_W-1:0];
  assign gbr_resp  = gbr_from1 ? m1_bresp : m0_bresp;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_turn_reg <= 1'b0;
    end else if (b_clash) begin
      b_turn_reg <= !b_turn_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Master ports
  // ----------------------------------------------------------------------------
  hic_arb_port #(
      .LANES          (Lanes),
      .CLASSES        (Classes),
      .LINE_INDEX_W   (LineIndexW),
      .RD_CREDITS     (RD_CREDITS),
      .WR_CREDITS     (WR_CREDITS),
      .META_RD_RESERVE(META_RD_RESERVE),
      .META_WR_RESERVE(META_WR_RESERVE),
      .MIG_RD_RESERVE (MIG_RD_RESERVE),
      .MIG_WR_RESERVE (MIG_WR_RESERVE)
  ) u_port0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_rd_valid (lane_rd0),
      .lane_wr_valid (lane_wr0),
      .lane_addr     (dq_addr),
      .lane_tag      (dq_tag),
      .lane_room     (lane_room0),
      .w_want        (w_want0),
      .w_source      (w_source0),
      .w_index       (w_index0),
      .w_go          (fetch_go0),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .meta_line_data(meta_line[DataW-1:0]),
      .meta_line_strb(meta_line[DataW+:StrbW]),
      .mig_line_data (mig_line[DataW-1:0]),
      .mig_line_strb (mig_line[DataW+:StrbW]),
      .meta_rd_push  (meta_rd_push && !meta_rd_port),
      .meta_rd_addr  (mr_addr),
      .meta_rd_src   (mr_src),
      .meta_rd_full  (meta_rd_full0),
      .meta_wr_push  (meta_wr_push && !meta_wr_port),
      .meta_wr_addr  (mw_addr),
      .meta_wr_src   (mw_src),
      .meta_wr_index (meta_slot),
      .meta_wr_full  (meta_wr_full0),
      .mig_rd_push   (mig_rd_push && !mig_rd_port),
      .mig_rd_addr   (gr_addr),
      .mig_rd_slot   (gr_slot),
      .mig_rd_full   (mig_rd_full0),
      .mig_wr_push   (mig_wr_push && !mig_wr_port),
      .mig_wr_addr   (gw_addr),
      .mig_wr_slot   (gw_slot),
      .mig_wr_index  (mig_slot),
      .mig_wr_full   (mig_wr_full0),
      .rd_give       (m0_rvalid && m0_rready),
      .rd_give_class (id_class(m0_rid)),
      .wr_give       (m0_bvalid && m0_bready),
      .wr_give_class (id_class(m0_bid)),
      .m_arid        (m0_arid),
      .m_araddr      (m0_araddr),
      .m_arqos       (m0_arqos),
      .m_arvalid     (m0_arvalid),
      .m_arready     (m0_arready),
      .m_awid        (m0_awid),
      .m_awaddr      (m0_awaddr),
      .m_awqos       (m0_awqos),
      .m_awvalid     (m0_awvalid),
      .m_awready     (m0_awready),
      .m_wdata       (m0_wdata),
      .m_wstrb       (m0_wstrb),
      .m_wvalid      (m0_wvalid),
      .m_wready      (m0_wready)
  );

  hic_arb_port #(
      .LANES          (Lanes),
      .CLASSES        (Classes),
      .LINE_INDEX_W   (LineIndexW),
      .RD_CREDITS     (RD_CREDITS),
      .WR_CREDITS     (WR_CREDITS),
      .META_RD_RESERVE(META_RD_RESERVE),
      .META_WR_RESERVE(META_WR_RESERVE),
      .MIG_RD_RESERVE (MIG_RD_RESERVE),
      .MIG_WR_RESERVE (MIG_WR_RESERVE)
  ) u_port1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_rd_valid (lane_rd1),
      .lane_wr_valid (lane_wr1),
      .lane_addr     (dq_addr),
      .lane_tag      (dq_tag),
      .lane_room     (lane_room1),
      .w_want        (w_want1),
      .w_source      (w_source1),
      .w_index       (w_index1),
      .w_go          (fetch_go1),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .meta_line_data(meta_line[DataW-1:0]),
      .meta_line_strb(meta_line[DataW+:StrbW]),
      .mig_line_data (mig_line[DataW-1:0]),
      .mig_line_strb (mig_line[DataW+:StrbW]),
      .meta_rd_push  (meta_rd_push && meta_rd_port),
      .meta_rd_addr  (mr_addr),
      .meta_rd_src   (mr_src),
      .meta_rd_full  (meta_rd_full1),
      .meta_wr_push  (meta_wr_push && meta_wr_port),
      .meta_wr_addr  (mw_addr),
      .meta_wr_src   (mw_src),
      .meta_wr_index (meta_slot),
      .meta_wr_full  (meta_wr_full1),
      .mig_rd_push   (mig_rd_push && mig_rd_port),
      .mig_rd_addr   (gr_addr),
      .mig_rd_slot   (gr_slot),
      .mig_rd_full   (mig_rd_full1),
      .mig_wr_push   (mig_wr_push && mig_wr_port),
      .mig_wr_addr   (gw_addr),
      .mig_wr_slot   (gw_slot),
      .mig_wr_index  (mig_slot),
      .mig_wr_full   (mig_wr_full1),
      .rd_give       (m1_rvalid && m1_rready),
      .rd_give_class (id_class(m1_rid)),
      .wr_give       (m1_bvalid && m1_bready),
      .wr_give_class (id_class(m1_bid)),
      .m_arid        (m1_arid),
      .m_araddr      (m1_araddr),
      .m_arqos       (m1_arqos),
      .m_arvalid     (m1_arvalid),
      .m_arready     (m1_arready),
      .m_awid        (m1_awid),
      .m_awaddr      (m1_awaddr),
      .m_awqos       (m1_awqos),
      .m_awvalid     (m1_awvalid),
      .m_awready     (m1_awready),
      .m_wdata       (m1_wdata),
      .m_wstrb       (m1_wstrb),
      .m_wvalid      (m1_wvalid),
      .m_wready      (m1_wready)
  );

  // ----------------------------------------------------------------------------
  // Fixed attributes
  // ----------------------------------------------------------------------------
  assign m0_arlen   = BeatLen;
  assign m0_arsize  = `HIC_SIZE_LINE;
  assign m0_arburst = `HIC_BURST_INCR;
  assign m0_arlock  = 1'b0;
  assign m0_arcache = CacheAttr;
  assign m0_arprot  = ProtAttr;
  assign m0_awlen   = BeatLen;
  assign m0_awsize  = `HIC_SIZE_LINE;
  assign m0_awburst = `HIC_BURST_INCR;
  assign m0_awlock  = 1'b0;
  assign m0_awcache = CacheAttr;
  assign m0_awprot  = ProtAttr;
  assign m0_wlast   = 1'b1;

  assign m1_arlen   = BeatLen;
  assign m1_arsize  = `HIC_SIZE_LINE;
  assign m1_arburst = `HIC_BURST_INCR;
  assign m1_arlock  = 1'b0;
  assign m1_arcache = CacheAttr;
  assign m1_arprot  = ProtAttr;
  assign m1_awlen   = BeatLen;
  assign m1_awsize  = `HIC_SIZE_LINE;
  assign m1_awburst = `HIC_BURST_INCR;
  assign m1_awlock  = 1'b0;
  assign m1_awcache = CacheAttr;
  assign m1_awprot  = ProtAttr;
  assign m1_wlast   = 1'b1;

endmodule
