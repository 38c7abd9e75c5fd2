// ============================================================================
// hic_arb_port.v : queues, class arbitration and issue of one master port
// ============================================================================

`include "hic_defs.vh"

module hic_arb_port #(
    parameter integer       LANES           = `HIC_MC_BANKS,
    parameter integer       CLASSES         = 3,
    parameter integer       QUEUE_DEPTH     = 8,
    parameter integer       QUEUE_ROOM      = 5,
    parameter integer       STAGE_DEPTH     = 4,
    parameter integer       WDATA_DEPTH     = 4,
    parameter integer       META_DEPTH      = 2,
    parameter integer       MIG_DEPTH       = 2,
    parameter integer       RD_CREDITS      = 64,
    parameter integer       WR_CREDITS      = 48,
    parameter integer       META_RD_RESERVE = 4,
    parameter integer       META_WR_RESERVE = 4,
    parameter integer       MIG_RD_RESERVE  = 4,
    parameter integer       MIG_WR_RESERVE  = 4,
    parameter         [3:0] DEMAND_QOS      = 4'h8,
    parameter         [3:0] META_QOS        = 4'hC,
    parameter         [3:0] MIG_QOS         = 4'h4
) (
    input wire clk,
    input wire rst_n,

    // demand lanes
    input  wire [            LANES-1:0] lane_rd_valid,
    input  wire [            LANES-1:0] lane_wr_valid,
    input  wire [LANES*`HIC_LINE_W-1:0] lane_addr,
    input  wire [ LANES*`HIC_TAG_W-1:0] lane_tag,
    output wire [            LANES-1:0] lane_room,

    // write data fetch
    output wire [               1:0] fetch_avail,
    output wire [2*`HIC_WSLOT_W-1:0] fetch_slot,
    input  wire                      fetch_go,
    input  wire                      fetch_host,
    input  wire [ 2*`HIC_DATA_W-1:0] wd_data,
    input  wire [ 2*`HIC_STRB_W-1:0] wd_strb,

    // metadata requests
    input  wire                   meta_rd_push,
    input  wire [`HIC_LINE_W-1:0] meta_rd_addr,
    input  wire [`HIC_DSRC_W-1:0] meta_rd_src,
    output wire                   meta_rd_full,
    input  wire                   meta_wr_push,
    input  wire [`HIC_LINE_W-1:0] meta_wr_addr,
    input  wire [`HIC_DSRC_W-1:0] meta_wr_src,
    input  wire [`HIC_DATA_W-1:0] meta_wr_data,
    input  wire [`HIC_STRB_W-1:0] meta_wr_strb,
    output wire                   meta_wr_full,

    // migration requests
    input  wire                   mig_rd_push,
    input  wire [`HIC_LINE_W-1:0] mig_rd_addr,
    input  wire [`HIC_SLOT_W-1:0] mig_rd_slot,
    output wire                   mig_rd_full,
    input  wire                   mig_wr_push,
    input  wire [`HIC_LINE_W-1:0] mig_wr_addr,
    input  wire [`HIC_SLOT_W-1:0] mig_wr_slot,
    input  wire [`HIC_DATA_W-1:0] mig_wr_data,
    input  wire [`HIC_STRB_W-1:0] mig_wr_strb,
    output wire                   mig_wr_full,

    // responses returning credits
    input wire                    rd_give,
    input wire [`HIC_CLASS_W-1:0] rd_give_class,
    input wire                    wr_give,
    input wire [`HIC_CLASS_W-1:0] wr_give_class,

    // master port
    output wire [  `HIC_ID_W-1:0] m_arid,
    output wire [`HIC_ADDR_W-1:0] m_araddr,
    output wire [            3:0] m_arqos,
    output wire                   m_arvalid,
    input  wire                   m_arready,
    output wire [  `HIC_ID_W-1:0] m_awid,
    output wire [`HIC_ADDR_W-1:0] m_awaddr,
    output wire [            3:0] m_awqos,
    output wire                   m_awvalid,
    input  wire                   m_awready,
    output wire [`HIC_DATA_W-1:0] m_wdata,
    output wire [`HIC_STRB_W-1:0] m_wstrb,
    output wire                   m_wvalid,
    input  wire                   m_wready
);

  localparam integer LineW = `HIC_LINE_W;
  localparam integer TagW = `HIC_TAG_W;
  localparam integer IdW = `HIC_ID_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer StrbW = `HIC_STRB_W;
  localparam integer ClassW = `HIC_CLASS_W;
  localparam integer LaneEntryW = TagW + LineW;
  localparam integer QueueCountW = $clog2(QUEUE_DEPTH + 1);
  localparam integer StageCountW = $clog2(STAGE_DEPTH + 1);
  localparam [StageCountW:0] StageLimit = STAGE_DEPTH[StageCountW:0];
  localparam integer StageW = IdW + LineW + StrbW + DataW;
  localparam integer WdataW = StrbW + DataW;
  localparam integer MetaRdW = `HIC_DSRC_W + LineW;
  localparam integer MetaWrW = `HIC_DSRC_W + LineW + StrbW + DataW;
  localparam integer MigRdW = `HIC_SLOT_W + LineW;
  localparam integer MigWrW = `HIC_SLOT_W + LineW + StrbW + DataW;
  localparam integer RdCountW = $clog2(RD_CREDITS + 1);
  localparam integer WrCountW = $clog2(WR_CREDITS + 1);
  localparam integer RoomLimit = QUEUE_DEPTH - QUEUE_ROOM;
  localparam [ClassW-1:0] Demand = `HIC_CLASS_DEMAND;
  localparam [ClassW-1:0] Meta = `HIC_CLASS_META;
  localparam [ClassW-1:0] Mig = `HIC_CLASS_MIG;

  // Slot positions 3 and 1 of every four issues on a channel belong to the
  // metadata and migration classes while they have a request and a credit.
  // A metadata slot that metadata leaves goes to migration before demand, so
  // page copies are not held to a quarter of a channel that demand fills.
  function automatic [ClassW-1:0] slot_owner(input [1:0] position);
    begin
      case (position)
        2'd3:    slot_owner = Meta;
        2'd1:    slot_owner = Mig;
        default: slot_owner = Demand;
      endcase
    end
  endfunction

  function automatic [ClassW-1:0] pick_class(input [3:0] request, input [1:0] position);
    begin
      if (request[slot_owner(position)]) begin
        pick_class = slot_owner(position);
      end else if ((position == 2'd3) && request[Mig]) begin
        pick_class = Mig;
      end else if (request[Demand]) begin
        pick_class = Demand;
      end else if (request[Meta]) begin
        pick_class = Meta;
      end else begin
        pick_class = Mig;
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Demand lane queues
  // ----------------------------------------------------------------------------
  wire [           LANES-1:0] rd_empty;
  wire [           LANES-1:0] rd_pop;
  wire [           LANES-1:0] rd_push;
  wire [           LANES-1:0] rd_grant;
  wire [           LANES-1:0] rd_head_valid;
  wire [           LANES-1:0] wr_empty;
  wire [           LANES-1:0] wr_pop;
  wire [           LANES-1:0] wr_host;
  wire [LANES*LaneEntryW-1:0] rd_head;
  wire [LANES*LaneEntryW-1:0] wr_head;
  wire                        ar_take_demand;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LaneEntryW-1:0] lane_entry = {lane_tag[lane*TagW+:TagW], lane_addr[lane*LineW+:LineW]};
      wire [LaneEntryW-1:0] rd_data;
      wire [QueueCountW-1:0] rd_count;
      wire [QueueCountW-1:0] wr_count;
      wire [LaneEntryW-1:0] wr_data;
      wire rd_full;
      wire wr_full;

      // A read that finds its queue empty may go straight to the AR register
      // in the cycle it arrives, which keeps the idle-block latency.
      assign rd_head_valid[lane] = !rd_empty[lane] || lane_rd_valid[lane];
      assign rd_head[lane*LaneEntryW+:LaneEntryW] = rd_empty[lane] ? lane_entry : rd_data;
      assign rd_pop[lane] = ar_take_demand && rd_grant[lane] && !rd_empty[lane];
      assign rd_push[lane] = lane_rd_valid[lane] &&
          !(ar_take_demand && rd_grant[lane] && rd_empty[lane]);

      hic_fifo #(
          .WIDTH(LaneEntryW),
          .DEPTH(QUEUE_DEPTH)
      ) u_rd_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (rd_push[lane]),
          .push_data(lane_entry),
          .full     (rd_full),
          .pop      (rd_pop[lane]),
          .pop_data (rd_data),
          .empty    (rd_empty[lane]),
          .count    (rd_count)
      );

      hic_fifo #(
          .WIDTH(LaneEntryW),
          .DEPTH(QUEUE_DEPTH)
      ) u_wr_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (lane_wr_valid[lane]),
          .push_data(lane_entry),
          .full     (wr_full),
          .pop      (wr_pop[lane]),
          .pop_data (wr_data),
          .empty    (wr_empty[lane]),
          .count    (wr_count)
      );

      assign wr_head[lane*LaneEntryW+:LaneEntryW] = wr_data;
      assign wr_host[lane] = wr_data[LineW+`HIC_TAG_PORT];
      assign lane_room[lane] = (rd_count <= RoomLimit[QueueCountW-1:0]) &&
          (wr_count <= RoomLimit[QueueCountW-1:0]);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Metadata request queues
  // ----------------------------------------------------------------------------
  wire                            meta_rd_empty;
  wire                            meta_rd_pop;
  wire [             MetaRdW-1:0] meta_rd_head;
  wire                            meta_wr_empty;
  wire                            meta_wr_pop;
  wire [             MetaWrW-1:0] meta_wr_head;
  wire [$clog2(META_DEPTH+1)-1:0] meta_rd_count;
  wire [$clog2(META_DEPTH+1)-1:0] meta_wr_count;

  hic_fifo #(
      .WIDTH(MetaRdW),
      .DEPTH(META_DEPTH)
  ) u_meta_rd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (meta_rd_push),
      .push_data({meta_rd_src, meta_rd_addr}),
      .full     (meta_rd_full),
      .pop      (meta_rd_pop),
      .pop_data (meta_rd_head),
      .empty    (meta_rd_empty),
      .count    (meta_rd_count)
  );

  hic_fifo #(
      .WIDTH(MetaWrW),
      .DEPTH(META_DEPTH)
  ) u_meta_wr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (meta_wr_push),
      .push_data({meta_wr_src, meta_wr_addr, meta_wr_strb, meta_wr_data}),
      .full     (meta_wr_full),
      .pop      (meta_wr_pop),
      .pop_data (meta_wr_head),
      .empty    (meta_wr_empty),
      .count    (meta_wr_count)
  );

  // ----------------------------------------------------------------------------
  // Migration request queues
  // ----------------------------------------------------------------------------
  // A migration write carries its data, so the queue entry is its staging
  // entry and its W beat joins the W queue when the address issues.
  wire                           mig_rd_empty;
  wire                           mig_rd_pop;
  wire [             MigRdW-1:0] mig_rd_head;
  wire                           mig_wr_empty;
  wire                           mig_wr_pop;
  wire [             MigWrW-1:0] mig_wr_head;
  wire [$clog2(MIG_DEPTH+1)-1:0] mig_rd_count;
  wire [$clog2(MIG_DEPTH+1)-1:0] mig_wr_count;

  hic_fifo #(
      .WIDTH(MigRdW),
      .DEPTH(MIG_DEPTH)
  ) u_mig_rd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mig_rd_push),
      .push_data({mig_rd_slot, mig_rd_addr}),
      .full     (mig_rd_full),
      .pop      (mig_rd_pop),
      .pop_data (mig_rd_head),
      .empty    (mig_rd_empty),
      .count    (mig_rd_count)
  );

  hic_fifo #(
      .WIDTH(MigWrW),
      .DEPTH(MIG_DEPTH)
  ) u_mig_wr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mig_wr_push),
      .push_data({mig_wr_slot, mig_wr_addr, mig_wr_strb, mig_wr_data}),
      .full     (mig_wr_full),
      .pop      (mig_wr_pop),
      .pop_data (mig_wr_head),
      .empty    (mig_wr_empty),
      .count    (mig_wr_count)
  );

  // ----------------------------------------------------------------------------
  // Read credits
  // ----------------------------------------------------------------------------
  wire [         CLASSES-1:0] rd_available;
  wire [                 3:0] rd_available_all = {{(4 - CLASSES) {1'b0}}, rd_available};
  wire                        ar_issue;
  reg  [          ClassW-1:0] ar_class;
  wire [CLASSES*RdCountW-1:0] rd_outstanding;
  wire [        RdCountW-1:0] rd_shared_used;

  hic_arb_credit #(
      .CLASSES     (CLASSES),
      .TOTAL       (RD_CREDITS),
      .META_RESERVE(META_RD_RESERVE),
      .MIG_RESERVE (MIG_RD_RESERVE)
  ) u_rd_credit (
      .clk        (clk),
      .rst_n      (rst_n),
      .take       (ar_issue),
      .take_class (ar_class),
      .give       (rd_give),
      .give_class (rd_give_class),
      .available  (rd_available),
      .outstanding(rd_outstanding),
      .shared_used(rd_shared_used)
  );

  // ----------------------------------------------------------------------------
  // AR class arbitration
  // ----------------------------------------------------------------------------
  reg                   arvalid_reg;
  reg  [       IdW-1:0] arid_reg;
  reg  [     LineW-1:0] araddr_reg;
  reg  [           3:0] arqos_reg;
  reg  [           1:0] ar_position_reg;
  reg  [LaneEntryW-1:0] rd_pick;
  reg  [           3:0] ar_request;

  wire                  ar_load = !arvalid_reg || m_arready;

  always @(*) begin
    ar_request = 4'b0000;
    ar_request[Demand] = (|rd_head_valid) && rd_available_all[Demand];
    ar_request[Meta] = !meta_rd_empty && rd_available_all[Meta];
    ar_request[Mig] = !mig_rd_empty && rd_available_all[Mig];
    ar_class = pick_class(ar_request, ar_position_reg);
  end

  assign ar_issue       = ar_load && (|ar_request);
  assign ar_take_demand = ar_issue && (ar_class == Demand);
  assign meta_rd_pop    = ar_issue && (ar_class == Meta);
  assign mig_rd_pop     = ar_issue && (ar_class == Mig);

  hic_rr_arb #(
      .N(LANES)
  ) u_rd_lane_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rd_head_valid),
      .advance(ar_take_demand),
      .grant  (rd_grant)
  );

  always @(*) begin : read_select
    integer index;
    rd_pick = {LaneEntryW{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      rd_pick = rd_pick | ({LaneEntryW{rd_grant[index]}} & rd_head[index*LaneEntryW+:LaneEntryW]);
    end
  end

  // ----------------------------------------------------------------------------
  // AR output register
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg     <= 1'b0;
      ar_position_reg <= 2'd0;
    end else begin
      if (ar_load) begin
        arvalid_reg <= ar_issue;
      end
      if (ar_issue) begin
        ar_position_reg <= ar_position_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_issue) begin
      if (ar_class == Demand) begin
        arid_reg   <= {`HIC_DID_DEMAND, rd_pick[LineW+`HIC_TAG_PORT], rd_pick[LineW+:`HIC_SLOT_W]};
        araddr_reg <= rd_pick[LineW-1:0];
        arqos_reg  <= DEMAND_QOS;
      end else if (ar_class == Meta) begin
        arid_reg   <= {`HIC_DID_META, meta_rd_head[LineW+:`HIC_DSRC_W]};
        araddr_reg <= meta_rd_head[LineW-1:0];
        arqos_reg  <= META_QOS;
      end else begin
        arid_reg   <= {`HIC_DID_MIG, mig_rd_head[LineW+:`HIC_SLOT_W]};
        araddr_reg <= mig_rd_head[LineW-1:0];
        arqos_reg  <= MIG_QOS;
      end
    end
  end

  assign m_arvalid = arvalid_reg && rst_n;
  assign m_arid    = arid_reg;
  assign m_araddr  = {araddr_reg, {(`HIC_ADDR_W - LineW) {1'b0}}};
  assign m_arqos   = arqos_reg;

  // ----------------------------------------------------------------------------
  // Write data fetch
  // ----------------------------------------------------------------------------
  wire [LANES-1:0] fetch_grant_host0;
  wire [LANES-1:0] fetch_grant_host1;
  wire [LANES-1:0] fetch_request_host0 = ~wr_empty & ~wr_host;
  wire [LANES-1:0] fetch_request_host1 = ~wr_empty & wr_host;
  wire [StageCountW-1:0] stage_count;
  reg fetch_pending_reg;
  reg fetch_host_reg;
  reg [IdW-1:0] fetch_id_reg;
  reg [LineW-1:0] fetch_addr_reg;
  reg [LaneEntryW-1:0] fetch_pick_host0;
  reg [LaneEntryW-1:0] fetch_pick_host1;
  wire [LaneEntryW-1:0] fetch_pick = fetch_host ? fetch_pick_host1 : fetch_pick_host0;

  // A fetch still in flight holds its staging entry.
  wire stage_room = ({1'b0, stage_count} + {{StageCountW{1'b0}}, fetch_pending_reg}) < StageLimit;

  hic_rr_arb #(
      .N(LANES)
  ) u_fetch_arb_host0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (fetch_request_host0),
      .advance(fetch_go && !fetch_host),
      .grant  (fetch_grant_host0)
  );

  hic_rr_arb #(
      .N(LANES)
  ) u_fetch_arb_host1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (fetch_request_host1),
      .advance(fetch_go && fetch_host),
      .grant  (fetch_grant_host1)
  );

  always @(*) begin : fetch_select
    integer index;
    fetch_pick_host0 = {LaneEntryW{1'b0}};
    fetch_pick_host1 = {LaneEntryW{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      fetch_pick_host0 = fetch_pick_host0 |
          ({LaneEntryW{fetch_grant_host0[index]}} & wr_head[index*LaneEntryW+:LaneEntryW]);
      fetch_pick_host1 = fetch_pick_host1 |
          ({LaneEntryW{fetch_grant_host1[index]}} & wr_head[index*LaneEntryW+:LaneEntryW]);
    end
  end

  assign fetch_avail = {|fetch_request_host1 && stage_room, |fetch_request_host0 && stage_room};
  assign fetch_slot = {
    fetch_pick_host1[LineW+:`HIC_WSLOT_W], fetch_pick_host0[LineW+:`HIC_WSLOT_W]
  };
  assign wr_pop = {LANES{fetch_go}} & (fetch_host ? fetch_grant_host1 : fetch_grant_host0);

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending_reg <= 1'b0;
    end else begin
      fetch_pending_reg <= fetch_go;
    end
  end

  always @(posedge clk) begin
    if (fetch_go) begin
      fetch_host_reg <= fetch_host;
      fetch_id_reg <= {
        `HIC_DID_DEMAND, fetch_pick[LineW+`HIC_TAG_PORT], 1'b0, fetch_pick[LineW+:`HIC_WSLOT_W]
      };
      fetch_addr_reg <= fetch_pick[LineW-1:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Write staging buffer
  // ----------------------------------------------------------------------------
  wire              stage_empty;
  wire              stage_pop;
  wire [StageW-1:0] stage_head;
  wire [ DataW-1:0] fetch_data = fetch_host_reg ? wd_data[DataW+:DataW] : wd_data[0+:DataW];
  wire [ StrbW-1:0] fetch_strb = fetch_host_reg ? wd_strb[StrbW+:StrbW] : wd_strb[0+:StrbW];
  wire              stage_full;

  hic_fifo #(
      .WIDTH(StageW),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fetch_pending_reg),
      .push_data({fetch_id_reg, fetch_addr_reg, fetch_strb, fetch_data}),
      .full     (stage_full),
      .pop      (stage_pop),
      .pop_data (stage_head),
      .empty    (stage_empty),
      .count    (stage_count)
  );

  // ----------------------------------------------------------------------------
  // Write credits
  // ----------------------------------------------------------------------------
  wire [         CLASSES-1:0] wr_available;
  wire [                 3:0] wr_available_all = {{(4 - CLASSES) {1'b0}}, wr_available};
  wire                        aw_issue;
  reg  [          ClassW-1:0] aw_class;
  wire [CLASSES*WrCountW-1:0] wr_outstanding;
  wire [        WrCountW-1:0] wr_shared_used;

  hic_arb_credit #(
      .CLASSES     (CLASSES),
      .TOTAL       (WR_CREDITS),
      .META_RESERVE(META_WR_RESERVE),
      .MIG_RESERVE (MIG_WR_RESERVE)
  ) u_wr_credit (
      .clk        (clk),
      .rst_n      (rst_n),
      .take       (aw_issue),
      .take_class (aw_class),
      .give       (wr_give),
      .give_class (wr_give_class),
      .available  (wr_available),
      .outstanding(wr_outstanding),
      .shared_used(wr_shared_used)
  );

  // ----------------------------------------------------------------------------
  // AW class arbitration
  // ----------------------------------------------------------------------------
  reg                              awvalid_reg;
  reg  [                  IdW-1:0] awid_reg;
  reg  [                LineW-1:0] awaddr_reg;
  reg  [                      3:0] awqos_reg;
  reg  [                      1:0] aw_position_reg;
  reg  [                      3:0] aw_request;
  wire                             wdata_full;
  wire                             wdata_empty;
  wire [               WdataW-1:0] wdata_head;
  wire [$clog2(WDATA_DEPTH+1)-1:0] wdata_count;

  wire                             aw_load = (!awvalid_reg || m_awready) && !wdata_full;

  always @(*) begin
    aw_request = 4'b0000;
    aw_request[Demand] = !stage_empty && wr_available_all[Demand];
    aw_request[Meta] = !meta_wr_empty && wr_available_all[Meta];
    aw_request[Mig] = !mig_wr_empty && wr_available_all[Mig];
    aw_class = pick_class(aw_request, aw_position_reg);
  end

  assign aw_issue    = aw_load && (|aw_request);
  assign stage_pop   = aw_issue && (aw_class == Demand);
  assign meta_wr_pop = aw_issue && (aw_class == Meta);
  assign mig_wr_pop  = aw_issue && (aw_class == Mig);

  // ----------------------------------------------------------------------------
  // AW output register and W queue
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg     <= 1'b0;
      aw_position_reg <= 2'd0;
    end else begin
      if (!awvalid_reg || m_awready) begin
        awvalid_reg <= aw_issue;
      end
      if (aw_issue) begin
        aw_position_reg <= aw_position_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_issue) begin
      if (aw_class == Demand) begin
        awid_reg   <= stage_head[StageW-1-:IdW];
        awaddr_reg <= stage_head[WdataW+:LineW];
        awqos_reg  <= DEMAND_QOS;
      end else if (aw_class == Meta) begin
        awid_reg   <= {`HIC_DID_META, meta_wr_head[WdataW+LineW+:`HIC_DSRC_W]};
        awaddr_reg <= meta_wr_head[WdataW+:LineW];
        awqos_reg  <= META_QOS;
      end else begin
        awid_reg   <= {`HIC_DID_MIG, mig_wr_head[WdataW+LineW+:`HIC_SLOT_W]};
        awaddr_reg <= mig_wr_head[WdataW+:LineW];
        awqos_reg  <= MIG_QOS;
      end
    end
  end

  reg [WdataW-1:0] w_source;

  always @(*) begin
    case (aw_class)
      Demand:  w_source = stage_head[WdataW-1:0];
      Meta:    w_source = meta_wr_head[WdataW-1:0];
      default: w_source = mig_wr_head[WdataW-1:0];
    endcase
  end

  // Write data enters the W queue in the cycle its address is loaded, so W
  // beats leave in AW order and never wait for the AW handshake.
  hic_fifo #(
      .WIDTH(WdataW),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_issue),
      .push_data(w_source),
      .full     (wdata_full),
      .pop      (m_wvalid && m_wready),
      .pop_data (wdata_head),
      .empty    (wdata_empty),
      .count    (wdata_count)
  );

  assign m_awvalid = awvalid_reg && rst_n;
  assign m_awid    = awid_reg;
  assign m_awaddr  = {awaddr_reg, {(`HIC_ADDR_W - LineW) {1'b0}}};
  assign m_awqos   = awqos_reg;
  assign m_wvalid  = !wdata_empty && rst_n;
  assign m_wdata   = wdata_head[DataW-1:0];
  assign m_wstrb   = wdata_head[WdataW-1:DataW];

endmodule
