// ============================================================================
// hic_far.v : far-tier AXI4 master for demand and migration lines
// ============================================================================

`include "hic_defs.vh"

module hic_far #(
    parameter integer ENTRIES    = 32,
    parameter integer ERR_DROP_W = 3
) (
    input wire clk,
    input wire rst_n,

    // demand requests from hic_lock
    input  wire                   fh_valid,
    output wire                   fh_ready,
    input  wire                   fh_write,
    input  wire [`HIC_LINE_W-1:0] fh_addr,
    input  wire [`HIC_LINE_W-1:0] fh_line,
    input  wire [ `HIC_TAG_W-1:0] fh_tag,

    // write data fetch from hic_port, through hic_far_wd
    output wire                     fw_req,
    output wire                     fw_port,
    output wire [ `HIC_WSLOT_W-1:0] fw_slot,
    input  wire [              1:0] fw_busy,
    input  wire [2*`HIC_DATA_W-1:0] wd_data,
    input  wire [2*`HIC_STRB_W-1:0] wd_strb,

    // demand read returns, merged by hic_far_fr
    output wire                   fr_valid,
    input  wire                   fr_ready,
    output wire [ `HIC_TAG_W-1:0] fr_tag,
    output wire [`HIC_DATA_W-1:0] fr_data,
    output wire [            1:0] fr_resp,

    // demand write completions, taken every cycle
    output wire                  fb_valid,
    output wire [`HIC_TAG_W-1:0] fb_tag,
    output wire [           1:0] fb_resp,

    // migration lines from hic_mig
    input  wire                   fq_valid,
    output wire                   fq_ready,
    input  wire                   fq_write,
    input  wire [`HIC_LINE_W-1:0] fq_addr,
    input  wire [`HIC_SLOT_W-1:0] fq_slot,
    input  wire [`HIC_DATA_W-1:0] fq_data,
    output wire                   fqr_valid,
    input  wire                   fqr_ready,
    output wire [`HIC_SLOT_W-1:0] fqr_slot,
    output wire [`HIC_DATA_W-1:0] fqr_data,
    output wire [            1:0] fqr_resp,
    output wire                   fqb_valid,
    input  wire                   fqb_ready,
    output wire [`HIC_SLOT_W-1:0] fqb_slot,
    output wire [            1:0] fqb_resp,

    // geometry and status
    input  wire [`HIC_PAGE_W-1:0] cfg_far_base,
    output wire                   far_idle,

    // error lane
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    output wire [ERR_DROP_W-1:0] err_drop,

    // far master port
    output wire [      `HIC_ID_W-1:0] m_far_awid,
    output wire [    `HIC_ADDR_W-1:0] m_far_awaddr,
    output wire [     `HIC_LEN_W-1:0] m_far_awlen,
    output wire [                2:0] m_far_awsize,
    output wire [                1:0] m_far_awburst,
    output wire                       m_far_awlock,
    output wire [                3:0] m_far_awcache,
    output wire [                2:0] m_far_awprot,
    output wire [                3:0] m_far_awqos,
    output wire                       m_far_awvalid,
    input  wire                       m_far_awready,
    output wire [`HIC_FAR_DATA_W-1:0] m_far_wdata,
    output wire [`HIC_FAR_STRB_W-1:0] m_far_wstrb,
    output wire                       m_far_wlast,
    output wire                       m_far_wvalid,
    input  wire                       m_far_wready,
    input  wire [      `HIC_ID_W-1:0] m_far_bid,
    input  wire [                1:0] m_far_bresp,
    input  wire                       m_far_bvalid,
    output wire                       m_far_bready,
    output wire [      `HIC_ID_W-1:0] m_far_arid,
    output wire [    `HIC_ADDR_W-1:0] m_far_araddr,
    output wire [     `HIC_LEN_W-1:0] m_far_arlen,
    output wire [                2:0] m_far_arsize,
    output wire [                1:0] m_far_arburst,
    output wire                       m_far_arlock,
    output wire [                3:0] m_far_arcache,
    output wire [                2:0] m_far_arprot,
    output wire [                3:0] m_far_arqos,
    output wire                       m_far_arvalid,
    input  wire                       m_far_arready,
    input  wire [      `HIC_ID_W-1:0] m_far_rid,
    input  wire [`HIC_FAR_DATA_W-1:0] m_far_rdata,
    input  wire [                1:0] m_far_rresp,
    input  wire                       m_far_rlast,
    input  wire                       m_far_rvalid,
    output wire                       m_far_rready
);

  localparam integer LineW = `HIC_LINE_W;
  localparam integer IdW = `HIC_ID_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer StrbW = `HIC_STRB_W;
  localparam integer HalfW = `HIC_FAR_DATA_W;
  localparam integer HalfStrbW = `HIC_FAR_STRB_W;
  localparam integer EntryW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam integer QueueDepth = 4;
  localparam integer CountW = $clog2(QueueDepth + 1);
  localparam integer AddrReqW = IdW + LineW;
  localparam integer LineRetW = IdW + 2 + DataW;
  localparam integer WriteRetW = `HIC_SLOT_W + 2;

  // AXI attributes
  localparam [3:0] QosDemand = 4'd8;
  localparam [3:0] QosMigration = 4'd4;
  localparam [3:0] CacheNormal = 4'b0011;
  localparam [2:0] SizeHalfLine = 3'd5;
  localparam [7:0] LenTwoBeats = 8'd1;

  // ----------------------------------------------------------------------------
  // In-flight table
  // ----------------------------------------------------------------------------
  // One entry per transaction from its grant to its response handshake. The
  // entries bound the transactions in flight and carry the line hazard check.
  reg  [      ENTRIES-1:0] ent_valid_reg;
  reg  [      ENTRIES-1:0] ent_write_reg;
  reg  [      ENTRIES-1:0] ent_half_reg;
  reg  [ENTRIES*LineW-1:0] ent_addr_reg;
  reg  [  ENTRIES*IdW-1:0] ent_id_reg;
  reg  [ENTRIES*LineW-1:0] ent_line_reg;
  reg  [    ENTRIES*2-1:0] ent_resp_reg;

  wire [      ENTRIES-1:0] dem_clash;
  wire [      ENTRIES-1:0] mig_clash;
  wire [      ENTRIES-1:0] r_match;
  wire [      ENTRIES-1:0] b_match;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [LineW-1:0] addr = ent_addr_reg[entry*LineW+:LineW];
      wire [  IdW-1:0] id = ent_id_reg[entry*IdW+:IdW];
      assign dem_clash[entry] = ent_valid_reg[entry] && (addr == fh_addr) &&
          (ent_write_reg[entry] || fh_write);
      assign mig_clash[entry] = ent_valid_reg[entry] && (addr == fq_addr) &&
          (ent_write_reg[entry] || fq_write);
      assign r_match[entry] = ent_valid_reg[entry] && !ent_write_reg[entry] && (id == m_far_rid);
      assign b_match[entry] = ent_valid_reg[entry] && ent_write_reg[entry] && (id == m_far_bid);
    end
  endgenerate

  wire              free_found;
  wire [EntryW-1:0] free_index;
  wire              r_found;
  wire [EntryW-1:0] r_index;
  wire              b_found;
  wire [EntryW-1:0] b_index;

  hic_prio_enc #(
      .N(ENTRIES),
      .W(EntryW)
  ) u_free_enc (
      .in   (~ent_valid_reg),
      .found(free_found),
      .index(free_index)
  );

  hic_prio_enc #(
      .N      (ENTRIES),
      .W      (EntryW),
      .ONE_HOT(1)
  ) u_r_enc (
      .in   (r_match),
      .found(r_found),
      .index(r_index)
  );

  hic_prio_enc #(
      .N      (ENTRIES),
      .W      (EntryW),
      .ONE_HOT(1)
  ) u_b_enc (
      .in   (b_match),
      .found(b_found),
      .index(b_index)
  );

  // ----------------------------------------------------------------------------
  // Request grant
  // ----------------------------------------------------------------------------
  wire ar_full;
  wire [CountW-1:0] aw_count;
  wire [CountW-1:0] w_count;
  reg wst_valid_reg;

  wire [CountW-1:0] wst_count = {{(CountW - 1) {1'b0}}, wst_valid_reg};
  wire write_room = ((aw_count + wst_count) < QueueDepth[CountW-1:0]) &&
      ((w_count + wst_count) < QueueDepth[CountW-1:0]);
  wire fh_port = fh_tag[`HIC_TAG_PORT];

  wire dem_ok = fh_valid && !(|dem_clash) && free_found &&
      (fh_write ? (write_room && !fw_busy[fh_port]) : !ar_full);
  wire mig_b_room;
  wire mig_ok = fq_valid && !(|mig_clash) && free_found &&
      (fq_write ? (write_room && mig_b_room) : !ar_full);

  reg prefer_mig_reg;
  wire grant_dem = dem_ok && (!mig_ok || !prefer_mig_reg);
  wire grant_mig = mig_ok && !grant_dem;
  wire grant = grant_dem || grant_mig;

  wire sel_write = grant_dem ? fh_write : fq_write;
  wire [LineW-1:0] sel_addr = grant_dem ? fh_addr : fq_addr;
  wire [IdW-1:0] sel_id = grant_dem ? {1'b0, fh_port, fh_tag[`HIC_TAG_SLOT]} :
      {`HIC_DID_MIG, fq_slot};
  wire [LineW-1:0] far_base_line = {cfg_far_base, {`HIC_LINE_IN_PAGE_W{1'b0}}};

  assign fh_ready = grant_dem;
  assign fq_ready = grant_mig;
  assign fw_req   = grant_dem && fh_write;
  assign fw_port  = fh_port;
  assign fw_slot  = fh_tag[`HIC_WSLOT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_mig_reg <= 1'b0;
    end else if (grant) begin
      prefer_mig_reg <= grant_dem;
    end
  end

  // ----------------------------------------------------------------------------
  // Read address queue
  // ----------------------------------------------------------------------------
  wire                ar_empty;
  wire [  CountW-1:0] ar_count;
  wire [AddrReqW-1:0] ar_head;
  wire                ar_fire = m_far_arvalid && m_far_arready;

  hic_fifo #(
      .WIDTH(AddrReqW),
      .DEPTH(QueueDepth)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant && !sel_write),
      .push_data({sel_id, far_base_line + sel_addr}),
      .full     (ar_full),
      .pop      (ar_fire),
      .pop_data (ar_head),
      .empty    (ar_empty),
      .count    (ar_count)
  );

  // ----------------------------------------------------------------------------
  // Write stage: data arrives from the write buffer one cycle after the grant
  // ----------------------------------------------------------------------------
  reg [  IdW-1:0] wst_id_reg;
  reg [LineW-1:0] wst_addr_reg;
  reg             wst_mig_reg;
  reg             wst_port_reg;
  reg [DataW-1:0] wst_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wst_valid_reg <= 1'b0;
    end else begin
      wst_valid_reg <= grant && sel_write;
    end
  end

  always @(posedge clk) begin
    if (grant && sel_write) begin
      wst_id_reg   <= sel_id;
      wst_addr_reg <= far_base_line + sel_addr;
      wst_mig_reg  <= grant_mig;
      wst_port_reg <= fh_port;
      wst_data_reg <= fq_data;
    end
  end

  wire [      DataW-1:0] fetched_data = wd_data[wst_port_reg*DataW+:DataW];
  wire [      StrbW-1:0] fetched_strb = wd_strb[wst_port_reg*StrbW+:StrbW];
  wire [      DataW-1:0] wst_data = wst_mig_reg ? wst_data_reg : fetched_data;
  wire [      StrbW-1:0] wst_strb = wst_mig_reg ? {StrbW{1'b1}} : fetched_strb;

  // ----------------------------------------------------------------------------
  // Write address and data queues
  // ----------------------------------------------------------------------------
  wire                   aw_empty;
  wire                   aw_full;
  wire                   w_full;
  wire [   AddrReqW-1:0] aw_head;
  wire                   aw_fire = m_far_awvalid && m_far_awready;
  wire                   w_empty;
  wire [DataW+StrbW-1:0] w_head;
  reg                    w_beat_reg;
  wire                   w_fire = m_far_wvalid && m_far_wready;

  hic_fifo #(
      .WIDTH(AddrReqW),
      .DEPTH(QueueDepth)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wst_valid_reg),
      .push_data({wst_id_reg, wst_addr_reg}),
      .full     (aw_full),
      .pop      (aw_fire),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .count    (aw_count)
  );

  hic_fifo #(
      .WIDTH(DataW + StrbW),
      .DEPTH(QueueDepth)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wst_valid_reg),
      .push_data({wst_strb, wst_data}),
      .full     (w_full),
      .pop      (w_fire && w_beat_reg),
      .pop_data (w_head),
      .empty    (w_empty),
      .count    (w_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg <= 1'b0;
    end else if (w_fire) begin
      w_beat_reg <= !w_beat_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Address and data channels
  // ----------------------------------------------------------------------------
  wire [IdW-1:0] ar_id = ar_head[AddrReqW-1-:IdW];
  wire [IdW-1:0] aw_id = aw_head[AddrReqW-1-:IdW];

  assign m_far_arvalid = rst_n && !ar_empty;
  assign m_far_arid = ar_id;
  assign m_far_araddr = {ar_head[LineW-1:0], {`HIC_LINE_IN_PAGE_W{1'b0}}};
  assign m_far_arqos = (ar_id[IdW-1-:2] == `HIC_DID_MIG) ? QosMigration : QosDemand;
  assign m_far_arlen = LenTwoBeats;
  assign m_far_arsize = SizeHalfLine;
  assign m_far_arburst = `HIC_BURST_INCR;
  assign m_far_arlock = 1'b0;
  assign m_far_arcache = CacheNormal;
  assign m_far_arprot = 3'd0;

  assign m_far_awvalid = rst_n && !aw_empty;
  assign m_far_awid = aw_id;
  assign m_far_awaddr = {aw_head[LineW-1:0], {`HIC_LINE_IN_PAGE_W{1'b0}}};
  assign m_far_awqos = (aw_id[IdW-1-:2] == `HIC_DID_MIG) ? QosMigration : QosDemand;
  assign m_far_awlen = LenTwoBeats;
  assign m_far_awsize = SizeHalfLine;
  assign m_far_awburst = `HIC_BURST_INCR;
  assign m_far_awlock = 1'b0;
  assign m_far_awcache = CacheNormal;
  assign m_far_awprot = 3'd0;

  // lower half first
  assign m_far_wvalid = rst_n && !w_empty;
  assign m_far_wdata = w_beat_reg ? w_head[DataW-1:HalfW] : w_head[HalfW-1:0];
  assign m_far_wstrb = w_beat_reg ? w_head[DataW+StrbW-1:DataW+HalfStrbW] :
      w_head[DataW+HalfStrbW-1:DataW];
  assign m_far_wlast = w_beat_reg;

  // ----------------------------------------------------------------------------
  // Read beats
  // ----------------------------------------------------------------------------
  // The lower half of each line waits in a RAM slot of its entry, so beats of
  // different IDs may interleave.
  wire [CountW-1:0] rl_count;
  reg               mid_valid_reg;
  reg  [   IdW-1:0] mid_id_reg;
  reg  [       1:0] mid_resp_reg;
  reg  [ HalfW-1:0] mid_data_reg;
  reg  [ LineW-1:0] mid_line_reg;

  wire [CountW-1:0] mid_count = {{(CountW - 1) {1'b0}}, mid_valid_reg};
  assign m_far_rready = rst_n && ((rl_count + mid_count) < QueueDepth[CountW-1:0]);

  wire r_fire = m_far_rvalid && m_far_rready && r_found;
  wire r_second = ent_half_reg[r_index];
  wire [1:0] r_first_resp = ent_resp_reg[r_index*2+:2];
  wire [1:0] r_line_resp = r_first_resp[1] ? r_first_resp :
      (m_far_rresp[1] ? m_far_rresp : `HIC_RESP_OKAY);
  wire [HalfW-1:0] low_half;

  hic_ram_1r1w #(
      .WIDTH(HalfW),
      .DEPTH(ENTRIES)
  ) u_low_half (
      .clk  (clk),
      .wen  (r_fire && !r_second),
      .waddr(r_index),
      .wdata(m_far_rdata),
      .ren  (r_fire && r_second),
      .raddr(r_index),
      .rdata(low_half)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mid_valid_reg <= 1'b0;
    end else begin
      mid_valid_reg <= r_fire && r_second;
    end
  end

  always @(posedge clk) begin
    if (r_fire && r_second) begin
      mid_id_reg   <= m_far_rid;
      mid_resp_reg <= r_line_resp;
      mid_data_reg <= m_far_rdata;
      mid_line_reg <= ent_line_reg[r_index*LineW+:LineW];
    end
  end

  // ----------------------------------------------------------------------------
  // Read line returns
  // ----------------------------------------------------------------------------
  wire                rl_empty;
  wire                rl_full;
  wire [LineRetW-1:0] rl_head;
  wire [     IdW-1:0] rl_id = rl_head[LineRetW-1-:IdW];
  wire [         1:0] rl_resp = rl_head[DataW+:2];
  wire                rl_mig = (rl_id[IdW-1-:2] == `HIC_DID_MIG);
  wire                rl_pop = (fr_valid && fr_ready) || (fqr_valid && fqr_ready);

  hic_fifo #(
      .WIDTH(LineRetW),
      .DEPTH(QueueDepth)
  ) u_line_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mid_valid_reg),
      .push_data({mid_id_reg, mid_resp_reg, mid_data_reg, low_half}),
      .full     (rl_full),
      .pop      (rl_pop),
      .pop_data (rl_head),
      .empty    (rl_empty),
      .count    (rl_count)
  );

  assign fr_valid  = !rl_empty && !rl_mig;
  assign fr_tag    = {rl_id[`HIC_TAG_PORT-1], 1'b0, rl_id[`HIC_SLOT_W-1:0]};
  assign fr_data   = rl_head[DataW-1:0];
  assign fr_resp   = rl_resp[1] ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;

  assign fqr_valid = !rl_empty && rl_mig;
  assign fqr_slot  = rl_id[`HIC_SLOT_W-1:0];
  assign fqr_data  = rl_head[DataW-1:0];
  assign fqr_resp  = rl_resp;

  // ----------------------------------------------------------------------------
  // Write responses
  // ----------------------------------------------------------------------------
  // Demand and migration responses are queued apart. A migration write is
  // granted only with a queue place kept for its response, so the B channel
  // never waits for the copier, which takes a far response only in a cycle
  // without a DRAM one, and a demand response is never stuck behind it.
  localparam integer MigBDepth = ENTRIES;
  localparam integer MigBCountW = $clog2(MigBDepth + 1);

  wire                  bid_mig = (m_far_bid[IdW-1-:2] == `HIC_DID_MIG);
  wire                  mb_empty;
  wire                  mb_full;
  wire [MigBCountW-1:0] mb_count;
  wire [ WriteRetW-1:0] mb_head;
  wire                  b_fire = m_far_bvalid && m_far_bready && b_found;
  wire                  mb_pop = fqb_valid && fqb_ready;
  wire                  mb_push = b_fire && bid_mig;
  reg  [MigBCountW-1:0] mig_writes_reg;

  assign mig_b_room   = ({1'b0, mig_writes_reg} + {1'b0, mb_count}) < MigBDepth[MigBCountW:0];
  assign m_far_bready = rst_n && (!bid_mig || !mb_full);

  // migration writes granted and not yet answered
  always @(posedge clk) begin
    if (!rst_n) begin
      mig_writes_reg <= {MigBCountW{1'b0}};
    end else if (grant_mig && fq_write && !mb_push) begin
      mig_writes_reg <= mig_writes_reg + 1'b1;
    end else if (mb_push && !(grant_mig && fq_write)) begin
      mig_writes_reg <= mig_writes_reg - 1'b1;
    end
  end

  hic_fifo #(
      .WIDTH(WriteRetW),
      .DEPTH(MigBDepth)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mb_push),
      .push_data({m_far_bid[`HIC_SLOT_W-1:0], m_far_bresp}),
      .full     (mb_full),
      .pop      (mb_pop),
      .pop_data (mb_head),
      .empty    (mb_empty),
      .count    (mb_count)
  );

  reg                   db_valid_reg;
  reg                   db_port_reg;
  reg [`HIC_SLOT_W-1:0] db_slot_reg;
  reg                   db_failed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      db_valid_reg <= 1'b0;
    end else begin
      db_valid_reg <= b_fire && !bid_mig;
    end
  end

  always @(posedge clk) begin
    if (b_fire && !bid_mig) begin
      db_port_reg   <= m_far_bid[`HIC_TAG_PORT-1];
      db_slot_reg   <= m_far_bid[`HIC_SLOT_W-1:0];
      db_failed_reg <= m_far_bresp[1];
    end
  end

  assign fb_valid = db_valid_reg;
  assign fb_tag = {db_port_reg, 1'b1, db_slot_reg};
  assign fb_resp = db_failed_reg ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;

  assign fqb_valid = !mb_empty;
  assign fqb_slot = mb_head[WriteRetW-1-:`HIC_SLOT_W];
  assign fqb_resp = mb_head[1:0];

  // ----------------------------------------------------------------------------
  // Table update
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_reg <= {ENTRIES{1'b0}};
      ent_half_reg  <= {ENTRIES{1'b0}};
    end else begin
      if (r_fire && !r_second) begin
        ent_half_reg[r_index] <= 1'b1;
      end
      if (r_fire && r_second) begin
        ent_valid_reg[r_index] <= 1'b0;
        ent_half_reg[r_index]  <= 1'b0;
      end
      if (b_fire) begin
        ent_valid_reg[b_index] <= 1'b0;
      end
      if (grant) begin
        ent_valid_reg[free_index] <= 1'b1;
        ent_half_reg[free_index]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      ent_write_reg[free_index]             <= sel_write;
      ent_addr_reg[free_index*LineW+:LineW] <= sel_addr;
      ent_id_reg[free_index*IdW+:IdW]       <= sel_id;
      ent_line_reg[free_index*LineW+:LineW] <= fh_line;
    end
    if (r_fire && !r_second) begin
      ent_resp_reg[r_index*2+:2] <= m_far_rresp;
    end
  end

  // ----------------------------------------------------------------------------
  // Demand error records
  // ----------------------------------------------------------------------------
  wire rd_error = mid_valid_reg && mid_resp_reg[1] && (mid_id_reg[IdW-1] == `HIC_DID_DEMAND);
  wire wr_error = b_fire && m_far_bresp[1] && (m_far_bid[IdW-1] == `HIC_DID_DEMAND);

  reg [`HIC_ERR_W-1:0] rd_rec;
  reg [`HIC_ERR_W-1:0] wr_rec;

  always @(*) begin
    rd_rec                 = {`HIC_ERR_W{1'b0}};
    rd_rec[`HIC_ERR_CODE]  = `HIC_EC_DEM_RD;
    rd_rec[`HIC_ERR_ID]    = {mid_id_reg[`HIC_TAG_PORT-1], 1'b0, mid_id_reg[`HIC_SLOT_W-1:0]};
    rd_rec[`HIC_ERR_PORT]  = mid_id_reg[`HIC_TAG_PORT-1];
    rd_rec[`HIC_ERR_WRITE] = 1'b0;
    rd_rec[`HIC_ERR_RESP]  = `HIC_RESP_SLVERR;
    rd_rec[`HIC_ERR_ADDR]  = {mid_line_reg, {`HIC_LINE_IN_PAGE_W{1'b0}}};
    rd_rec[`HIC_ERR_INFO]  = {21'd0, 1'b1, mid_resp_reg};

    wr_rec                 = {`HIC_ERR_W{1'b0}};
    wr_rec[`HIC_ERR_CODE]  = `HIC_EC_DEM_WR;
    wr_rec[`HIC_ERR_ID]    = {m_far_bid[`HIC_TAG_PORT-1], 1'b1, m_far_bid[`HIC_SLOT_W-1:0]};
    wr_rec[`HIC_ERR_PORT]  = m_far_bid[`HIC_TAG_PORT-1];
    wr_rec[`HIC_ERR_WRITE] = 1'b1;
    wr_rec[`HIC_ERR_RESP]  = `HIC_RESP_SLVERR;
    wr_rec[`HIC_ERR_ADDR]  = {ent_line_reg[b_index*LineW+:LineW], {`HIC_LINE_IN_PAGE_W{1'b0}}};
    wr_rec[`HIC_ERR_INFO]  = {21'd0, 1'b1, m_far_bresp};
  end

  // A record that meets another waits one cycle in a holding register, and
  // only a third record in that cycle is dropped.
  reg err_valid_reg;
  reg [`HIC_ERR_W-1:0] err_rec_reg;
  reg err_drop_reg;
  reg hold_valid_reg;
  reg [`HIC_ERR_W-1:0] hold_rec_reg;

  wire first_valid = hold_valid_reg || rd_error || wr_error;
  wire [`HIC_ERR_W-1:0] first_rec = hold_valid_reg ? hold_rec_reg : (rd_error ? rd_rec : wr_rec);
  wire second_valid = hold_valid_reg ? (rd_error || wr_error) : (rd_error && wr_error);
  wire [`HIC_ERR_W-1:0] second_rec = (hold_valid_reg && rd_error) ? rd_rec : wr_rec;
  wire third_valid = hold_valid_reg && rd_error && wr_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg  <= 1'b0;
      err_drop_reg   <= 1'b0;
      hold_valid_reg <= 1'b0;
    end else begin
      err_valid_reg  <= first_valid;
      err_drop_reg   <= third_valid;
      hold_valid_reg <= second_valid;
    end
  end

  always @(posedge clk) begin
    if (first_valid) begin
      err_rec_reg <= first_rec;
    end
    if (second_valid) begin
      hold_rec_reg <= second_rec;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_rec = err_rec_reg;
  assign err_drop = {{(ERR_DROP_W - 1) {1'b0}}, err_drop_reg};

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  assign far_idle = !(|ent_valid_reg) && ar_empty && aw_empty && w_empty && !wst_valid_reg &&
      !mid_valid_reg && rl_empty && !db_valid_reg && mb_empty && !hold_valid_reg;

  // The queue limits are enforced by the grant and rready terms above
  wire unused_status = ^{m_far_rlast, fh_tag[`HIC_TAG_WRITE], ar_count, aw_full, w_full, rl_full};

endmodule
