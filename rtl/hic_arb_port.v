// ============================================================================
// hic_arb_port.v : queues, class arbitration and issue of one master port
// ============================================================================

`include "hic_defs.vh"

module hic_arb_port #(
    parameter integer       LANES           = `HIC_MC_BANKS,
    parameter integer       CLASSES         = 3,
    parameter integer       QUEUE_DEPTH     = 8,
    parameter integer       QUEUE_ROOM      = 5,
    parameter integer       LINE_INDEX_W    = 4,
    parameter integer       W_QUEUE_DEPTH   = 8,
    parameter integer       W_OUT_DEPTH     = 3,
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

    // W data fetch
    output wire                     w_want,
    output wire [              1:0] w_source,
    output wire [ `HIC_WSLOT_W-1:0] w_index,
    input  wire                     w_go,
    input  wire [2*`HIC_DATA_W-1:0] wd_data,
    input  wire [2*`HIC_STRB_W-1:0] wd_strb,
    input  wire [  `HIC_DATA_W-1:0] meta_line_data,
    input  wire [  `HIC_STRB_W-1:0] meta_line_strb,
    input  wire [  `HIC_DATA_W-1:0] mig_line_data,
    input  wire [  `HIC_STRB_W-1:0] mig_line_strb,

    // metadata requests
    input  wire                    meta_rd_push,
    input  wire [ `HIC_LINE_W-1:0] meta_rd_addr,
    input  wire [ `HIC_DSRC_W-1:0] meta_rd_src,
    output wire                    meta_rd_full,
    input  wire                    meta_wr_push,
    input  wire [ `HIC_LINE_W-1:0] meta_wr_addr,
    input  wire [ `HIC_DSRC_W-1:0] meta_wr_src,
    input  wire [LINE_INDEX_W-1:0] meta_wr_index,
    output wire                    meta_wr_full,

    // migration requests
    input  wire                    mig_rd_push,
    input  wire [ `HIC_LINE_W-1:0] mig_rd_addr,
    input  wire [ `HIC_SLOT_W-1:0] mig_rd_slot,
    output wire                    mig_rd_full,
    input  wire                    mig_wr_push,
    input  wire [ `HIC_LINE_W-1:0] mig_wr_addr,
    input  wire [ `HIC_SLOT_W-1:0] mig_wr_slot,
    input  wire [LINE_INDEX_W-1:0] mig_wr_index,
    output wire                    mig_wr_full,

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
  localparam integer WdataW = StrbW + DataW;
  localparam integer IndexW = `HIC_WSLOT_W;
  localparam integer WEntryW = 2 + IndexW;
  localparam integer WOutCountW = $clog2(W_OUT_DEPTH + 1);
  localparam [WOutCountW:0] WOutLimit = W_OUT_DEPTH[WOutCountW:0];
  localparam integer MetaRdW = `HIC_DSRC_W + LineW;
  localparam integer MetaWrW = `HIC_DSRC_W + LineW + LINE_INDEX_W;
  localparam integer MigRdW = `HIC_SLOT_W + LineW;
  localparam integer MigWrW = `HIC_SLOT_W + LineW + LINE_INDEX_W;
  localparam integer RdCountW = $clog2(RD_CREDITS + 1);
  localparam integer WrCountW = $clog2(WR_CREDITS + 1);
  localparam integer RoomLimit = QUEUE_DEPTH - QUEUE_ROOM;
  localparam [ClassW-1:0] Demand = `HIC_CLASS_DEMAND;
  localparam [ClassW-1:0] Meta = `HIC_CLASS_META;
  localparam [ClassW-1:0] Mig = `HIC_CLASS_MIG;

  // Buffer that holds the data of a W beat
  localparam [1:0] SourceHost0 = 2'd0;
  localparam [1:0] SourceHost1 = 2'd1;
  localparam [1:0] SourceMeta = 2'd2;
  localparam [1:0] SourceMig = 2'd3;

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
  wire [           LANES-1:0] wr_grant;
  wire [LANES*LaneEntryW-1:0] rd_head;
  wire [LANES*LaneEntryW-1:0] wr_head;
  wire                        ar_take_demand;
  wire                        aw_take_demand;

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
      assign wr_pop[lane] = aw_take_demand && wr_grant[lane];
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
      .push_data({meta_wr_src, meta_wr_addr, meta_wr_index}),
      .full     (meta_wr_full),
      .pop      (meta_wr_pop),
      .pop_data (meta_wr_head),
      .empty    (meta_wr_empty),
      .count    (meta_wr_count)
  );

  // ----------------------------------------------------------------------------
  // Migration request queues
  // ----------------------------------------------------------------------------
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
      .push_data({mig_wr_slot, mig_wr_addr, mig_wr_index}),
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
  reg                   awvalid_reg;
  reg  [       IdW-1:0] awid_reg;
  reg  [     LineW-1:0] awaddr_reg;
  reg  [           3:0] awqos_reg;
  reg  [           1:0] aw_position_reg;
  reg  [           3:0] aw_request;
  reg  [LaneEntryW-1:0] wr_pick;
  reg  [   WEntryW-1:0] w_entry;
  wire                  w_queue_full;

  wire                  aw_load = (!awvalid_reg || m_awready) && !w_queue_full;

  always @(*) begin
    aw_request = 4'b0000;
    aw_request[Demand] = !(&wr_empty) && wr_available_all[Demand];
    aw_request[Meta] = !meta_wr_empty && wr_available_all[Meta];
    aw_request[Mig] = !mig_wr_empty && wr_available_all[Mig];
    aw_class = pick_class(aw_request, aw_position_reg);
  end

  assign aw_issue       = aw_load && (|aw_request);
  assign aw_take_demand = aw_issue && (aw_class == Demand);
  assign meta_wr_pop    = aw_issue && (aw_class == Meta);
  assign mig_wr_pop     = aw_issue && (aw_class == Mig);

  hic_rr_arb #(
      .N(LANES)
  ) u_wr_lane_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (~wr_empty),
      .advance(aw_take_demand),
      .grant  (wr_grant)
  );

  always @(*) begin : write_select
    integer index;
    wr_pick = {LaneEntryW{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      wr_pick = wr_pick | ({LaneEntryW{wr_grant[index]}} & wr_head[index*LaneEntryW+:LaneEntryW]);
    end
  end

  // ----------------------------------------------------------------------------
  // AW output register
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
        awid_reg <= {
          `HIC_DID_DEMAND, wr_pick[LineW+`HIC_TAG_PORT], 1'b0, wr_pick[LineW+:`HIC_WSLOT_W]
        };
        awaddr_reg <= wr_pick[LineW-1:0];
        awqos_reg <= DEMAND_QOS;
      end else if (aw_class == Meta) begin
        awid_reg   <= {`HIC_DID_META, meta_wr_head[LINE_INDEX_W+LineW+:`HIC_DSRC_W]};
        awaddr_reg <= meta_wr_head[LINE_INDEX_W+:LineW];
        awqos_reg  <= META_QOS;
      end else begin
        awid_reg   <= {`HIC_DID_MIG, mig_wr_head[LINE_INDEX_W+LineW+:`HIC_SLOT_W]};
        awaddr_reg <= mig_wr_head[LINE_INDEX_W+:LineW];
        awqos_reg  <= MIG_QOS;
      end
    end
  end

  assign m_awvalid = awvalid_reg && rst_n;
  assign m_awid    = awid_reg;
  assign m_awaddr  = {awaddr_reg, {(`HIC_ADDR_W - LineW) {1'b0}}};
  assign m_awqos   = awqos_reg;

  // ----------------------------------------------------------------------------
  // W queue
  // ----------------------------------------------------------------------------
  // Every loaded address leaves the buffer and index of its data here, so W
  // follows AW order. A host write keeps its data in the write buffer of
  // hic_port, and a metadata or migration write in the line buffer of its
  // class, until the beat is fetched.
  always @(*) begin
    case (aw_class)
      Demand: begin
        w_entry = {1'b0, wr_pick[LineW+`HIC_TAG_PORT], wr_pick[LineW+:IndexW]};
      end
      Meta: begin
        w_entry = {SourceMeta, {(IndexW - LINE_INDEX_W) {1'b0}}, meta_wr_head[LINE_INDEX_W-1:0]};
      end
      default: begin
        w_entry = {SourceMig, {(IndexW - LINE_INDEX_W) {1'b0}}, mig_wr_head[LINE_INDEX_W-1:0]};
      end
    endcase
  end

  wire                               w_queue_empty;
  wire [                WEntryW-1:0] w_queue_head;
  wire [$clog2(W_QUEUE_DEPTH+1)-1:0] w_queue_count;

  hic_fifo #(
      .WIDTH(WEntryW),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_issue),
      .push_data(w_entry),
      .full     (w_queue_full),
      .pop      (w_go),
      .pop_data (w_queue_head),
      .empty    (w_queue_empty),
      .count    (w_queue_count)
  );

  // ----------------------------------------------------------------------------
  // W data fetch
  // ----------------------------------------------------------------------------
  // Every buffer returns its data one cycle after the read, so a fetch
  // reserves its place in the W output FIFO until the data lands.
  wire [WOutCountW-1:0] w_out_count;
  reg fetch_pending_reg;
  reg [1:0] fetch_source_reg;

  wire w_room = ({1'b0, w_out_count} + {{WOutCountW{1'b0}}, fetch_pending_reg}) < WOutLimit;

  assign w_want   = !w_queue_empty && w_room;
  assign w_source = w_queue_head[IndexW+:2];
  assign w_index  = w_queue_head[IndexW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending_reg <= 1'b0;
    end else begin
      fetch_pending_reg <= w_go;
    end
  end

  always @(posedge clk) begin
    if (w_go) begin
      fetch_source_reg <= w_source;
    end
  end

  reg [WdataW-1:0] fetch_line;

  always @(*) begin
    case (fetch_source_reg)
      SourceHost0: fetch_line = {wd_strb[0+:StrbW], wd_data[0+:DataW]};
      SourceHost1: fetch_line = {wd_strb[StrbW+:StrbW], wd_data[DataW+:DataW]};
      SourceMeta:  fetch_line = {meta_line_strb, meta_line_data};
      default:     fetch_line = {mig_line_strb, mig_line_data};
    endcase
  end

  // ----------------------------------------------------------------------------
  // W output FIFO
  // ----------------------------------------------------------------------------
  wire              w_out_full;
  wire              w_out_empty;
  wire [WdataW-1:0] w_out_head;

  hic_fifo #(
      .WIDTH(WdataW),
      .DEPTH(W_OUT_DEPTH)
  ) u_w_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fetch_pending_reg),
      .push_data(fetch_line),
      .full     (w_out_full),
      .pop      (m_wvalid && m_wready),
      .pop_data (w_out_head),
      .empty    (w_out_empty),
      .count    (w_out_count)
  );

  assign m_wvalid = !w_out_empty && rst_n;
  assign m_wdata  = w_out_head[DataW-1:0];
  assign m_wstrb  = w_out_head[WdataW-1:DataW];

endmodule
