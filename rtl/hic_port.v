// ============================================================================
// hic_port.v : host AXI4 ports, line split and hazard table
// ============================================================================

`include "hic_defs.vh"

module hic_port #(
    parameter integer ERR_DROP_W = 3,
    parameter integer RD_SLOTS   = `HIC_RD_SLOTS,
    parameter integer WR_SLOTS   = `HIC_WR_SLOTS
) (
    // clock and reset
    input wire clk,
    input wire rst_n,

    // host port 0
    input wire [`HIC_ID_W-1:0] s0_awid,
    input wire [`HIC_ADDR_W-1:0] s0_awaddr,
    input wire [`HIC_LEN_W-1:0] s0_awlen,
    input wire [2:0] s0_awsize,
    input wire [1:0] s0_awburst,
    input wire s0_awlock,
    input wire [3:0] s0_awcache,
    input wire [2:0] s0_awprot,
    input wire [3:0] s0_awqos,
    input wire s0_awvalid,
    output wire s0_awready,
    input wire [`HIC_DATA_W-1:0] s0_wdata,
    input wire [`HIC_STRB_W-1:0] s0_wstrb,
    input wire s0_wlast,
    input wire s0_wvalid,
    output wire s0_wready,
    output wire [`HIC_ID_W-1:0] s0_bid,
    output wire [1:0] s0_bresp,
    output wire s0_bvalid,
    input wire s0_bready,
    input wire [`HIC_ID_W-1:0] s0_arid,
    input wire [`HIC_ADDR_W-1:0] s0_araddr,
    input wire [`HIC_LEN_W-1:0] s0_arlen,
    input wire [2:0] s0_arsize,
    input wire [1:0] s0_arburst,
    input wire s0_arlock,
    input wire [3:0] s0_arcache,
    input wire [2:0] s0_arprot,
    input wire [3:0] s0_arqos,
    input wire s0_arvalid,
    output wire s0_arready,
    output wire [`HIC_ID_W-1:0] s0_rid,
    output wire [`HIC_DATA_W-1:0] s0_rdata,
    output wire [1:0] s0_rresp,
    output wire s0_rlast,
    output wire s0_rvalid,
    input wire s0_rready,

    // host port 1
    input wire [`HIC_ID_W-1:0] s1_awid,
    input wire [`HIC_ADDR_W-1:0] s1_awaddr,
    input wire [`HIC_LEN_W-1:0] s1_awlen,
    input wire [2:0] s1_awsize,
    input wire [1:0] s1_awburst,
    input wire s1_awlock,
    input wire [3:0] s1_awcache,
    input wire [2:0] s1_awprot,
    input wire [3:0] s1_awqos,
    input wire s1_awvalid,
    output wire s1_awready,
    input wire [`HIC_DATA_W-1:0] s1_wdata,
    input wire [`HIC_STRB_W-1:0] s1_wstrb,
    input wire s1_wlast,
    input wire s1_wvalid,
    output wire s1_wready,
    output wire [`HIC_ID_W-1:0] s1_bid,
    output wire [1:0] s1_bresp,
    output wire s1_bvalid,
    input wire s1_bready,
    input wire [`HIC_ID_W-1:0] s1_arid,
    input wire [`HIC_ADDR_W-1:0] s1_araddr,
    input wire [`HIC_LEN_W-1:0] s1_arlen,
    input wire [2:0] s1_arsize,
    input wire [1:0] s1_arburst,
    input wire s1_arlock,
    input wire [3:0] s1_arcache,
    input wire [2:0] s1_arprot,
    input wire [3:0] s1_arqos,
    input wire s1_arvalid,
    output wire s1_arready,
    output wire [`HIC_ID_W-1:0] s1_rid,
    output wire [`HIC_DATA_W-1:0] s1_rdata,
    output wire [1:0] s1_rresp,
    output wire s1_rlast,
    output wire s1_rvalid,
    input wire s1_rready,

    // lookup streams: port 0 read, port 0 write, port 1 read, port 1 write
    output wire [            4-1:0] lq_valid,
    input  wire [            4-1:0] lq_ready,
    output wire [4*`HIC_LINE_W-1:0] lq_line,
    output wire [ 4*`HIC_TAG_W-1:0] lq_tag,
    output wire [            4-1:0] lq_full,

    // completions without a DRAM access
    input wire [           4-1:0] pc_valid,
    input wire [4*`HIC_TAG_W-1:0] pc_tag,
    input wire [         4*2-1:0] pc_resp,
    input wire [           4-1:0] pc_zero,

    // downstream returns
    input wire [             2-1:0] rr_valid,
    input wire [ 2*`HIC_SLOT_W-1:0] rr_slot,
    input wire [ 2*`HIC_DATA_W-1:0] rr_data,
    input wire [           2*2-1:0] rr_resp,
    input wire [             2-1:0] br_valid,
    input wire [2*`HIC_WSLOT_W-1:0] br_slot,
    input wire [           2*2-1:0] br_resp,

    // forwarded read lines
    input  wire                   fr_valid,
    output wire                   fr_ready,
    input  wire [ `HIC_TAG_W-1:0] fr_tag,
    input  wire [`HIC_DATA_W-1:0] fr_data,
    input  wire [            1:0] fr_resp,

    // far demand write completions, taken in every cycle as B returns are
    input wire                  fb_valid,
    input wire [`HIC_TAG_W-1:0] fb_tag,
    input wire [           1:0] fb_resp,

    // write data fetch
    input  wire [             2-1:0] wd_req,
    input  wire [2*`HIC_WSLOT_W-1:0] wd_slot,
    output wire [ 2*`HIC_DATA_W-1:0] wd_data,
    output wire [ 2*`HIC_STRB_W-1:0] wd_strb,

    // configuration
    input wire                   cfg_enable,
    input wire [`HIC_PAGE_W-1:0] cfg_host_pages,

    // error lanes of hic_mcache, hic_lock and hic_far, registered with the
    // tag of a failed host line resolved to its AXI ID
    input  wire [           3-1:0] ir_valid,
    input  wire [3*`HIC_ERR_W-1:0] ir_rec,
    input  wire [           3-1:0] ir_host,
    input  wire [3*ERR_DROP_W-1:0] ir_drop,
    output wire [           3-1:0] ir_res_valid,
    output wire [3*`HIC_ERR_W-1:0] ir_res_rec,
    output wire [3*ERR_DROP_W-1:0] ir_res_drop,

    // errors, events and status
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    output wire [ERR_DROP_W-1:0] err_drop,
    output wire [           1:0] ev_rd_lines,
    output wire [           1:0] ev_wr_lines,
    output wire [           1:0] ev_host_err,
    output wire                  port_idle
);

  localparam integer KeyW = 12;
  localparam integer PendDepth = 8;
  localparam integer RdEntries = 2 * RD_SLOTS;
  localparam integer WrEntries = 2 * WR_SLOTS;
  localparam integer ErrLanes = 8;
  localparam integer Lookups = 3;

  // AxLOCK, AxCACHE, AxPROT and AxQOS do not change how a burst is served, and
  // the W beat count comes from AxLEN, so WLAST is only checked by assertion.
  wire unused_attributes = ^{s0_awlock, s0_awcache, s0_awprot, s0_awqos, s0_wlast, s0_arlock,
                             s0_arcache, s0_arprot, s0_arqos, s1_awlock, s1_awcache, s1_awprot,
                             s1_awqos, s1_wlast, s1_arlock, s1_arcache, s1_arprot, s1_arqos};

  // Only bit 1 of a forwarded or far write response matters, as for a
  // downstream return, and a write slot needs five bits of the tag.
  wire unused_forward_resp = ^{fr_resp[0], fb_resp[0], fb_tag[`HIC_WSLOT_W]};

  // ----------------------------------------------------------------------------
  // Hazard table
  // ----------------------------------------------------------------------------
  wire rd0_insert;
  wire [`HIC_SLOT_W-1:0] rd0_index;
  wire [KeyW-1:0] rd0_key;
  wire [`HIC_LINE_IN_PAGE_W-1:0] rd0_low;
  wire [`HIC_LINE_IN_PAGE_W-1:0] rd0_high;
  wire rd1_insert;
  wire [`HIC_SLOT_W-1:0] rd1_index;
  wire [KeyW-1:0] rd1_key;
  wire [`HIC_LINE_IN_PAGE_W-1:0] rd1_low;
  wire [`HIC_LINE_IN_PAGE_W-1:0] rd1_high;
  wire wr0_insert;
  wire [`HIC_WSLOT_W-1:0] wr0_index;
  wire [KeyW-1:0] wr0_key;
  wire [`HIC_LINE_IN_PAGE_W-1:0] wr0_low;
  wire [`HIC_LINE_IN_PAGE_W-1:0] wr0_high;
  wire wr1_insert;
  wire [`HIC_WSLOT_W-1:0] wr1_index;
  wire [KeyW-1:0] wr1_key;
  wire [`HIC_LINE_IN_PAGE_W-1:0] wr1_low;
  wire [`HIC_LINE_IN_PAGE_W-1:0] wr1_high;
  wire [WrEntries-1:0] rd0_wait_wr;
  wire [WrEntries-1:0] rd1_wait_wr;
  wire [WrEntries-1:0] wr0_wait_wr;
  wire [RdEntries-1:0] wr0_wait_rd;
  wire [WrEntries-1:0] wr1_wait_wr;
  wire [RdEntries-1:0] wr1_wait_rd;
  wire [RdEntries-1:0] release_rd;
  wire [WrEntries-1:0] release_wr;

  hic_port_haz #(
      .KEY_W   (KeyW),
      .RD_SLOTS(RD_SLOTS),
      .WR_SLOTS(WR_SLOTS)
  ) u_haz (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd0_insert (rd0_insert),
      .rd0_index  (rd0_index),
      .rd0_key    (rd0_key),
      .rd0_low    (rd0_low),
      .rd0_high   (rd0_high),
      .wr0_insert (wr0_insert),
      .wr0_index  (wr0_index),
      .wr0_key    (wr0_key),
      .wr0_low    (wr0_low),
      .wr0_high   (wr0_high),
      .rd1_insert (rd1_insert),
      .rd1_index  (rd1_index),
      .rd1_key    (rd1_key),
      .rd1_low    (rd1_low),
      .rd1_high   (rd1_high),
      .wr1_insert (wr1_insert),
      .wr1_index  (wr1_index),
      .wr1_key    (wr1_key),
      .wr1_low    (wr1_low),
      .wr1_high   (wr1_high),
      .release_rd (release_rd),
      .release_wr (release_wr),
      .rd0_wait_wr(rd0_wait_wr),
      .rd1_wait_wr(rd1_wait_wr),
      .wr0_wait_wr(wr0_wait_wr),
      .wr0_wait_rd(wr0_wait_rd),
      .wr1_wait_wr(wr1_wait_wr),
      .wr1_wait_rd(wr1_wait_rd)
  );

  // ----------------------------------------------------------------------------
  // Forwarded lines and tag lookups
  // ----------------------------------------------------------------------------
  wire [1:0] fr_port_valid;
  wire [1:0] fr_port_ready;
  wire fr_port = fr_tag[`HIC_TAG_PORT];

  // A forwarded line is always a read, so its tag has the write bit clear.
  wire fr_read = fr_valid && !fr_tag[`HIC_TAG_WRITE];

  assign fr_port_valid[0] = fr_read && !fr_port;
  assign fr_port_valid[1] = fr_read && fr_port;
  assign fr_ready = fr_port_ready[fr_port];

  wire [1:0] fb_port_valid;
  wire fb_port = fb_tag[`HIC_TAG_PORT];
  wire fb_write = fb_valid && fb_tag[`HIC_TAG_WRITE];

  assign fb_port_valid[0] = fb_write && !fb_port;
  assign fb_port_valid[1] = fb_write && fb_port;

  wire [ Lookups*`HIC_SLOT_W-1:0] lookup_slot;
  wire [Lookups*`HIC_WSLOT_W-1:0] lookup_wslot;
  wire [   Lookups*`HIC_ID_W-1:0] rd0_lookup_id;
  wire [   Lookups*`HIC_ID_W-1:0] wr0_lookup_id;
  wire [   Lookups*`HIC_ID_W-1:0] rd1_lookup_id;
  wire [   Lookups*`HIC_ID_W-1:0] wr1_lookup_id;

  // ----------------------------------------------------------------------------
  // Host port 0
  // ----------------------------------------------------------------------------
  wire                            rd0_err_valid;
  wire [          `HIC_ERR_W-1:0] rd0_err_rec;
  wire                            rd0_err_taken;
  wire                            rd0_line_err_valid;
  wire [          `HIC_ERR_W-1:0] rd0_line_err_rec;
  wire                            rd0_ev_line;
  wire                            rd0_ev_error;
  wire                            rd0_idle;
  wire                            wr0_err_valid;
  wire [          `HIC_ERR_W-1:0] wr0_err_rec;
  wire                            wr0_err_taken;
  wire                            wr0_line_err_valid;
  wire [          `HIC_ERR_W-1:0] wr0_line_err_rec;
  wire [            `HIC_LEN_W:0] wr0_ev_lines;
  wire                            wr0_ev_error;
  wire                            wr0_idle;

  hic_port_rd #(
      .PORT      (0),
      .KEY_W     (KeyW),
      .PEND_DEPTH(PendDepth),
      .LOOKUPS   (Lookups),
      .SLOTS     (RD_SLOTS),
      .WR_SLOTS  (WR_SLOTS)
  ) u_rd0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .s_arid        (s0_arid),
      .s_araddr      (s0_araddr),
      .s_arlen       (s0_arlen),
      .s_arsize      (s0_arsize),
      .s_arburst     (s0_arburst),
      .s_arvalid     (s0_arvalid),
      .s_arready     (s0_arready),
      .s_rid         (s0_rid),
      .s_rdata       (s0_rdata),
      .s_rresp       (s0_rresp),
      .s_rlast       (s0_rlast),
      .s_rvalid      (s0_rvalid),
      .s_rready      (s0_rready),
      .haz_insert    (rd0_insert),
      .haz_index     (rd0_index),
      .haz_key       (rd0_key),
      .haz_low       (rd0_low),
      .haz_high      (rd0_high),
      .haz_wait_wr   (rd0_wait_wr),
      .release_wr    (release_wr),
      .haz_release   (release_rd[0*RD_SLOTS+:RD_SLOTS]),
      .lq_valid      (lq_valid[0]),
      .lq_ready      (lq_ready[0]),
      .lq_line       (lq_line[0*`HIC_LINE_W+:`HIC_LINE_W]),
      .lq_tag        (lq_tag[0*`HIC_TAG_W+:`HIC_TAG_W]),
      .pc_valid      (pc_valid),
      .pc_tag        (pc_tag),
      .pc_resp       (pc_resp),
      .pc_zero       (pc_zero),
      .rr_valid      (rr_valid[0]),
      .rr_slot       (rr_slot[0*`HIC_SLOT_W+:`HIC_SLOT_W]),
      .rr_data       (rr_data[0*`HIC_DATA_W+:`HIC_DATA_W]),
      .rr_resp       (rr_resp[0*2+:2]),
      .fr_valid      (fr_port_valid[0]),
      .fr_ready      (fr_port_ready[0]),
      .fr_slot       (fr_tag[`HIC_TAG_SLOT]),
      .fr_data       (fr_data),
      .fr_failed     (fr_resp[1]),
      .id_slot       (lookup_slot),
      .id_value      (rd0_lookup_id),
      .err_valid     (rd0_err_valid),
      .err_rec       (rd0_err_rec),
      .err_taken     (rd0_err_taken),
      .line_err_valid(rd0_line_err_valid),
      .line_err_rec  (rd0_line_err_rec),
      .ev_line       (rd0_ev_line),
      .ev_error      (rd0_ev_error),
      .idle          (rd0_idle)
  );

  hic_port_wr #(
      .PORT    (0),
      .KEY_W   (KeyW),
      .PLACES  (PendDepth),
      .LOOKUPS (Lookups),
      .SLOTS   (WR_SLOTS),
      .RD_SLOTS(RD_SLOTS)
  ) u_wr0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .s_awid        (s0_awid),
      .s_awaddr      (s0_awaddr),
      .s_awlen       (s0_awlen),
      .s_awsize      (s0_awsize),
      .s_awburst     (s0_awburst),
      .s_awvalid     (s0_awvalid),
      .s_awready     (s0_awready),
      .s_wdata       (s0_wdata),
      .s_wstrb       (s0_wstrb),
      .s_wvalid      (s0_wvalid),
      .s_wready      (s0_wready),
      .s_bid         (s0_bid),
      .s_bresp       (s0_bresp),
      .s_bvalid      (s0_bvalid),
      .s_bready      (s0_bready),
      .haz_insert    (wr0_insert),
      .haz_index     (wr0_index),
      .haz_key       (wr0_key),
      .haz_low       (wr0_low),
      .haz_high      (wr0_high),
      .haz_wait_wr   (wr0_wait_wr),
      .haz_wait_rd   (wr0_wait_rd),
      .release_wr    (release_wr),
      .release_rd    (release_rd),
      .haz_release   (release_wr[0*WR_SLOTS+:WR_SLOTS]),
      .lq_valid      (lq_valid[1]),
      .lq_ready      (lq_ready[1]),
      .lq_line       (lq_line[1*`HIC_LINE_W+:`HIC_LINE_W]),
      .lq_tag        (lq_tag[1*`HIC_TAG_W+:`HIC_TAG_W]),
      .lq_full       (lq_full[1]),
      .pc_valid      (pc_valid),
      .pc_tag        (pc_tag),
      .pc_resp       (pc_resp),
      .br_valid      (br_valid[0]),
      .br_slot       (br_slot[0*`HIC_WSLOT_W+:`HIC_WSLOT_W]),
      .br_resp       (br_resp[0*2+:2]),
      .fb_valid      (fb_port_valid[0]),
      .fb_slot       (fb_tag[`HIC_WSLOT_W-1:0]),
      .fb_failed     (fb_resp[1]),
      .wd_req        (wd_req[0]),
      .wd_slot       (wd_slot[0*`HIC_WSLOT_W+:`HIC_WSLOT_W]),
      .wd_data       (wd_data[0*`HIC_DATA_W+:`HIC_DATA_W]),
      .wd_strb       (wd_strb[0*`HIC_STRB_W+:`HIC_STRB_W]),
      .id_slot       (lookup_wslot),
      .id_value      (wr0_lookup_id),
      .err_valid     (wr0_err_valid),
      .err_rec       (wr0_err_rec),
      .err_taken     (wr0_err_taken),
      .line_err_valid(wr0_line_err_valid),
      .line_err_rec  (wr0_line_err_rec),
      .ev_lines      (wr0_ev_lines),
      .ev_error      (wr0_ev_error),
      .idle          (wr0_idle)
  );

  // ----------------------------------------------------------------------------
  // Host port 1
  // ----------------------------------------------------------------------------
  wire                  rd1_err_valid;
  wire [`HIC_ERR_W-1:0] rd1_err_rec;
  wire                  rd1_err_taken;
  wire                  rd1_line_err_valid;
  wire [`HIC_ERR_W-1:0] rd1_line_err_rec;
  wire                  rd1_ev_line;
  wire                  rd1_ev_error;
  wire                  rd1_idle;
  wire                  wr1_err_valid;
  wire [`HIC_ERR_W-1:0] wr1_err_rec;
  wire                  wr1_err_taken;
  wire                  wr1_line_err_valid;
  wire [`HIC_ERR_W-1:0] wr1_line_err_rec;
  wire [  `HIC_LEN_W:0] wr1_ev_lines;
  wire                  wr1_ev_error;
  wire                  wr1_idle;

  hic_port_rd #(
      .PORT      (1),
      .KEY_W     (KeyW),
      .PEND_DEPTH(PendDepth),
      .LOOKUPS   (Lookups),
      .SLOTS     (RD_SLOTS),
      .WR_SLOTS  (WR_SLOTS)
  ) u_rd1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .s_arid        (s1_arid),
      .s_araddr      (s1_araddr),
      .s_arlen       (s1_arlen),
      .s_arsize      (s1_arsize),
      .s_arburst     (s1_arburst),
      .s_arvalid     (s1_arvalid),
      .s_arready     (s1_arready),
      .s_rid         (s1_rid),
      .s_rdata       (s1_rdata),
      .s_rresp       (s1_rresp),
      .s_rlast       (s1_rlast),
      .s_rvalid      (s1_rvalid),
      .s_rready      (s1_rready),
      .haz_insert    (rd1_insert),
      .haz_index     (rd1_index),
      .haz_key       (rd1_key),
      .haz_low       (rd1_low),
      .haz_high      (rd1_high),
      .haz_wait_wr   (rd1_wait_wr),
      .release_wr    (release_wr),
      .haz_release   (release_rd[1*RD_SLOTS+:RD_SLOTS]),
      .lq_valid      (lq_valid[2]),
      .lq_ready      (lq_ready[2]),
      .lq_line       (lq_line[2*`HIC_LINE_W+:`HIC_LINE_W]),
      .lq_tag        (lq_tag[2*`HIC_TAG_W+:`HIC_TAG_W]),
      .pc_valid      (pc_valid),
      .pc_tag        (pc_tag),
      .pc_resp       (pc_resp),
      .pc_zero       (pc_zero),
      .rr_valid      (rr_valid[1]),
      .rr_slot       (rr_slot[1*`HIC_SLOT_W+:`HIC_SLOT_W]),
      .rr_data       (rr_data[1*`HIC_DATA_W+:`HIC_DATA_W]),
      .rr_resp       (rr_resp[1*2+:2]),
      .fr_valid      (fr_port_valid[1]),
      .fr_ready      (fr_port_ready[1]),
      .fr_slot       (fr_tag[`HIC_TAG_SLOT]),
      .fr_data       (fr_data),
      .fr_failed     (fr_resp[1]),
      .id_slot       (lookup_slot),
      .id_value      (rd1_lookup_id),
      .err_valid     (rd1_err_valid),
      .err_rec       (rd1_err_rec),
      .err_taken     (rd1_err_taken),
      .line_err_valid(rd1_line_err_valid),
      .line_err_rec  (rd1_line_err_rec),
      .ev_line       (rd1_ev_line),
      .ev_error      (rd1_ev_error),
      .idle          (rd1_idle)
  );

  hic_port_wr #(
      .PORT    (1),
      .KEY_W   (KeyW),
      .PLACES  (PendDepth),
      .LOOKUPS (Lookups),
      .SLOTS   (WR_SLOTS),
      .RD_SLOTS(RD_SLOTS)
  ) u_wr1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .s_awid        (s1_awid),
      .s_awaddr      (s1_awaddr),
      .s_awlen       (s1_awlen),
      .s_awsize      (s1_awsize),
      .s_awburst     (s1_awburst),
      .s_awvalid     (s1_awvalid),
      .s_awready     (s1_awready),
      .s_wdata       (s1_wdata),
      .s_wstrb       (s1_wstrb),
      .s_wvalid      (s1_wvalid),
      .s_wready      (s1_wready),
      .s_bid         (s1_bid),
      .s_bresp       (s1_bresp),
      .s_bvalid      (s1_bvalid),
      .s_bready      (s1_bready),
      .haz_insert    (wr1_insert),
      .haz_index     (wr1_index),
      .haz_key       (wr1_key),
      .haz_low       (wr1_low),
      .haz_high      (wr1_high),
      .haz_wait_wr   (wr1_wait_wr),
      .haz_wait_rd   (wr1_wait_rd),
      .release_wr    (release_wr),
      .release_rd    (release_rd),
      .haz_release   (release_wr[1*WR_SLOTS+:WR_SLOTS]),
      .lq_valid      (lq_valid[3]),
      .lq_ready      (lq_ready[3]),
      .lq_line       (lq_line[3*`HIC_LINE_W+:`HIC_LINE_W]),
      .lq_tag        (lq_tag[3*`HIC_TAG_W+:`HIC_TAG_W]),
      .lq_full       (lq_full[3]),
      .pc_valid      (pc_valid),
      .pc_tag        (pc_tag),
      .pc_resp       (pc_resp),
      .br_valid      (br_valid[1]),
      .br_slot       (br_slot[1*`HIC_WSLOT_W+:`HIC_WSLOT_W]),
      .br_resp       (br_resp[1*2+:2]),
      .fb_valid      (fb_port_valid[1]),
      .fb_slot       (fb_tag[`HIC_WSLOT_W-1:0]),
      .fb_failed     (fb_resp[1]),
      .wd_req        (wd_req[1]),
      .wd_slot       (wd_slot[1*`HIC_WSLOT_W+:`HIC_WSLOT_W]),
      .wd_data       (wd_data[1*`HIC_DATA_W+:`HIC_DATA_W]),
      .wd_strb       (wd_strb[1*`HIC_STRB_W+:`HIC_STRB_W]),
      .id_slot       (lookup_wslot),
      .id_value      (wr1_lookup_id),
      .err_valid     (wr1_err_valid),
      .err_rec       (wr1_err_rec),
      .err_taken     (wr1_err_taken),
      .line_err_valid(wr1_line_err_valid),
      .line_err_rec  (wr1_line_err_rec),
      .ev_lines      (wr1_ev_lines),
      .ev_error      (wr1_ev_error),
      .idle          (wr1_idle)
  );

  // Read streams carry no strobes.
  assign lq_full[0] = 1'b0;
  assign lq_full[2] = 1'b0;

  // ----------------------------------------------------------------------------
  // Error queue, record IDs and events
  // ----------------------------------------------------------------------------
  // Lanes 0 to 3 carry failed demand lines and lanes 4 to 7 the records of
  // port-answered bursts.
  wire [ErrLanes-1:0] err_lane_valid = {
    rd1_err_valid,
    wr1_err_valid,
    rd0_err_valid,
    wr0_err_valid,
    wr1_line_err_valid,
    rd1_line_err_valid,
    wr0_line_err_valid,
    rd0_line_err_valid
  };
  wire [ErrLanes*`HIC_ERR_W-1:0] err_lane_rec = {
    rd1_err_rec,
    wr1_err_rec,
    rd0_err_rec,
    wr0_err_rec,
    wr1_line_err_rec,
    rd1_line_err_rec,
    wr0_line_err_rec,
    rd0_line_err_rec
  };

  wire [3:0] answer_taken;
  wire err_quiet;

  assign wr0_err_taken = answer_taken[0];
  assign rd0_err_taken = answer_taken[1];
  assign wr1_err_taken = answer_taken[2];
  assign rd1_err_taken = answer_taken[3];

  hic_port_err #(
      .ERR_DROP_W(ERR_DROP_W)
  ) u_err (
      .clk           (clk),
      .rst_n         (rst_n),
      .ir_valid      (ir_valid),
      .ir_rec        (ir_rec),
      .ir_host       (ir_host),
      .ir_drop       (ir_drop),
      .ir_res_valid  (ir_res_valid),
      .ir_res_rec    (ir_res_rec),
      .ir_res_drop   (ir_res_drop),
      .lookup_slot   (lookup_slot),
      .lookup_wslot  (lookup_wslot),
      .rd0_lookup_id (rd0_lookup_id),
      .wr0_lookup_id (wr0_lookup_id),
      .rd1_lookup_id (rd1_lookup_id),
      .wr1_lookup_id (wr1_lookup_id),
      .err_lane_valid(err_lane_valid),
      .err_lane_rec  (err_lane_rec),
      .answer_taken  (answer_taken),
      .channel_error ({wr1_ev_error, rd1_ev_error, wr0_ev_error, rd0_ev_error}),
      .rd_line       ({rd1_ev_line, rd0_ev_line}),
      .wr0_lines     (wr0_ev_lines),
      .wr1_lines     (wr1_ev_lines),
      .err_valid     (err_valid),
      .err_rec       (err_rec),
      .err_drop      (err_drop),
      .ev_rd_lines   (ev_rd_lines),
      .ev_wr_lines   (ev_wr_lines),
      .ev_host_err   (ev_host_err),
      .quiet         (err_quiet)
  );

  // ----------------------------------------------------------------------------
  // Status
  // ----------------------------------------------------------------------------
  reg port_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_idle_reg <= 1'b1;
    end else begin
      port_idle_reg <= rd0_idle && wr0_idle && rd1_idle && wr1_idle && err_quiet;
    end
  end

  assign port_idle = port_idle_reg;

endmodule
