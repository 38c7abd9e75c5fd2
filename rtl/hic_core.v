// ============================================================================
// hic_core.v : units and their interconnect
// ============================================================================

`include "hic_defs.vh"

module hic_core #(
    parameter integer FAR_EN = 0
) (
    // clock and reset
    input wire clk,
    input wire rst_n,

    // host port 0
    input  wire [  `HIC_ID_W-1:0] s0_awid,
    input  wire [`HIC_ADDR_W-1:0] s0_awaddr,
    input  wire [ `HIC_LEN_W-1:0] s0_awlen,
    input  wire [            2:0] s0_awsize,
    input  wire [            1:0] s0_awburst,
    input  wire                   s0_awlock,
    input  wire [            3:0] s0_awcache,
    input  wire [            2:0] s0_awprot,
    input  wire [            3:0] s0_awqos,
    input  wire                   s0_awvalid,
    output wire                   s0_awready,
    input  wire [`HIC_DATA_W-1:0] s0_wdata,
    input  wire [`HIC_STRB_W-1:0] s0_wstrb,
    input  wire                   s0_wlast,
    input  wire                   s0_wvalid,
    output wire                   s0_wready,
    output wire [  `HIC_ID_W-1:0] s0_bid,
    output wire [            1:0] s0_bresp,
    output wire                   s0_bvalid,
    input  wire                   s0_bready,
    input  wire [  `HIC_ID_W-1:0] s0_arid,
    input  wire [`HIC_ADDR_W-1:0] s0_araddr,
    input  wire [ `HIC_LEN_W-1:0] s0_arlen,
    input  wire [            2:0] s0_arsize,
    input  wire [            1:0] s0_arburst,
    input  wire                   s0_arlock,
    input  wire [            3:0] s0_arcache,
    input  wire [            2:0] s0_arprot,
    input  wire [            3:0] s0_arqos,
    input  wire                   s0_arvalid,
    output wire                   s0_arready,
    output wire [  `HIC_ID_W-1:0] s0_rid,
    output wire [`HIC_DATA_W-1:0] s0_rdata,
    output wire [            1:0] s0_rresp,
    output wire                   s0_rlast,
    output wire                   s0_rvalid,
    input  wire                   s0_rready,

    // host port 1
    input  wire [  `HIC_ID_W-1:0] s1_awid,
    input  wire [`HIC_ADDR_W-1:0] s1_awaddr,
    input  wire [ `HIC_LEN_W-1:0] s1_awlen,
    input  wire [            2:0] s1_awsize,
    input  wire [            1:0] s1_awburst,
    input  wire                   s1_awlock,
    input  wire [            3:0] s1_awcache,
    input  wire [            2:0] s1_awprot,
    input  wire [            3:0] s1_awqos,
    input  wire                   s1_awvalid,
    output wire                   s1_awready,
    input  wire [`HIC_DATA_W-1:0] s1_wdata,
    input  wire [`HIC_STRB_W-1:0] s1_wstrb,
    input  wire                   s1_wlast,
    input  wire                   s1_wvalid,
    output wire                   s1_wready,
    output wire [  `HIC_ID_W-1:0] s1_bid,
    output wire [            1:0] s1_bresp,
    output wire                   s1_bvalid,
    input  wire                   s1_bready,
    input  wire [  `HIC_ID_W-1:0] s1_arid,
    input  wire [`HIC_ADDR_W-1:0] s1_araddr,
    input  wire [ `HIC_LEN_W-1:0] s1_arlen,
    input  wire [            2:0] s1_arsize,
    input  wire [            1:0] s1_arburst,
    input  wire                   s1_arlock,
    input  wire [            3:0] s1_arcache,
    input  wire [            2:0] s1_arprot,
    input  wire [            3:0] s1_arqos,
    input  wire                   s1_arvalid,
    output wire                   s1_arready,
    output wire [  `HIC_ID_W-1:0] s1_rid,
    output wire [`HIC_DATA_W-1:0] s1_rdata,
    output wire [            1:0] s1_rresp,
    output wire                   s1_rlast,
    output wire                   s1_rvalid,
    input  wire                   s1_rready,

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
    output wire                   m1_rready,

    // far port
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
    output wire                       m_far_rready,

    // registers
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`HIC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`HIC_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [`HIC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // interrupt
    output wire irq
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  localparam integer Streams = 4;
  localparam integer Banks = `HIC_MC_BANKS;
  localparam integer Ports = 2;
  localparam integer DropW = 3;

  // configuration
  wire cfg_enable;
  wire [`HIC_PAGE_W-1:0] cfg_host_pages;
  wire [`HIC_PAGE_W-1:0] cfg_tt_base;
  wire [`HIC_PAGE_W-1:0] cfg_cbmp_base;
  wire [`HIC_PAGE_W-1:0] cfg_fbmp_base;
  wire [`HIC_PAGE_W-1:0] cfg_mgd_base;
  wire [`HIC_PAGE_W-1:0] cfg_mgd_chunks;
  wire [`HIC_PAGE_W-1:0] cfg_pool_limit;
  wire [`HIC_PAGE_W-1:0] cfg_far_base;
  wire [`HIC_PAGE_W-1:0] cfg_far_frames;

  // lookup requests
  wire [Streams-1:0] lq_valid;
  wire [Streams-1:0] lq_ready;
  wire [Streams*`HIC_LINE_W-1:0] lq_line;
  wire [Streams*`HIC_TAG_W-1:0] lq_tag;

  // dispatch
  wire [Banks-1:0] dp_valid;
  wire [Banks*`HIC_TAG_W-1:0] dp_tag;
  wire [Banks*`HIC_LINE_W-1:0] dp_line;
  wire [Banks*`HIC_LK_W-1:0] dp_kind;
  wire [Banks*`HIC_PAYLOAD_W-1:0] dp_entry;
  wire [Banks-1:0] dp_ready;

  // demand queue
  wire [Banks-1:0] dq_valid;
  wire [Banks-1:0] dq_write;
  wire [Banks*`HIC_LINE_W-1:0] dq_addr;
  wire [Banks*`HIC_TAG_W-1:0] dq_tag;
  wire [Banks-1:0] dq_ready;

  // completions without memory access
  wire [Banks-1:0] pc_valid;
  wire [Banks*`HIC_TAG_W-1:0] pc_tag;
  wire [Banks*2-1:0] pc_resp;
  wire [Banks-1:0] pc_zero;

  // downstream returns
  wire [Ports-1:0] rr_valid;
  wire [Ports*`HIC_SLOT_W-1:0] rr_slot;
  wire [Ports*`HIC_DATA_W-1:0] rr_data;
  wire [Ports*2-1:0] rr_resp;
  wire [Ports-1:0] br_valid;
  wire [Ports*`HIC_WSLOT_W-1:0] br_slot;
  wire [Ports*2-1:0] br_resp;

  // write data fetch
  wire [Ports-1:0] wd_req;
  wire [Ports*`HIC_WSLOT_W-1:0] wd_slot;
  wire [Ports*`HIC_DATA_W-1:0] wd_data;
  wire [Ports*`HIC_STRB_W-1:0] wd_strb;

  // metadata traffic
  wire mr_valid;
  wire mr_ready;
  wire [`HIC_LINE_W-1:0] mr_addr;
  wire [`HIC_DSRC_W-1:0] mr_src;
  wire mw_valid;
  wire mw_ready;
  wire [`HIC_LINE_W-1:0] mw_addr;
  wire [`HIC_DSRC_W-1:0] mw_src;
  wire [`HIC_DATA_W-1:0] mw_data;
  wire [`HIC_STRB_W-1:0] mw_strb;
  wire mrr_valid;
  wire [`HIC_DSRC_W-1:0] mrr_src;
  wire [`HIC_DATA_W-1:0] mrr_data;
  wire [2-1:0] mrr_resp;
  wire mbr_valid;
  wire [`HIC_DSRC_W-1:0] mbr_src;
  wire [2-1:0] mbr_resp;

  // error lanes
  wire port_err_valid;
  wire [`HIC_ERR_W-1:0] port_err_rec;
  wire [DropW-1:0] port_err_drop;
  wire mc_err_valid;
  wire [`HIC_ERR_W-1:0] mc_err_rec;
  wire mc_err_drop;
  wire lk_err_valid;
  wire [`HIC_ERR_W-1:0] lk_err_rec;
  wire [DropW-1:0] lk_err_drop;

  // event counters
  wire [2-1:0] ev_rd_lines;
  wire [2-1:0] ev_wr_lines;
  wire [2-1:0] ev_host_err;
  wire [3-1:0] ev_meta_hit;
  wire [3-1:0] ev_meta_miss;
  wire ev_meta_wb;
  wire ev_ecc_corr;
  wire ev_ecc_uncorr;
  wire [3-1:0] ev_zero_rd;
  wire [3-1:0] ev_err_page;
  wire port_idle;
  wire mc_idle;

  // ==========================================================================
  // Registers
  // ==========================================================================

  hic_cfg #(
      .FAR_EN    (FAR_EN),
      .ERR_DROP_W(DropW)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pslverr (s_apb_pslverr),
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .cfg_tt_base   (cfg_tt_base),
      .cfg_cbmp_base (cfg_cbmp_base),
      .cfg_fbmp_base (cfg_fbmp_base),
      .cfg_mgd_base  (cfg_mgd_base),
      .cfg_mgd_chunks(cfg_mgd_chunks),
      .cfg_pool_limit(cfg_pool_limit),
      .cfg_far_base  (cfg_far_base),
      .cfg_far_frames(cfg_far_frames),
      .port_err_valid(port_err_valid),
      .port_err_rec  (port_err_rec),
      .port_err_drop (port_err_drop),
      .mc_err_valid  (mc_err_valid),
      .mc_err_rec    (mc_err_rec),
      .mc_err_drop   ({{(DropW - 1) {1'b0}}, mc_err_drop}),
      .lk_err_valid  (lk_err_valid),
      .lk_err_rec    (lk_err_rec),
      .lk_err_drop   (lk_err_drop),
      .ev_rd_lines   (ev_rd_lines),
      .ev_wr_lines   (ev_wr_lines),
      .ev_host_err   (ev_host_err),
      .ev_meta_hit   (ev_meta_hit),
      .ev_meta_miss  (ev_meta_miss),
      .ev_meta_wb    (ev_meta_wb),
      .ev_ecc_corr   (ev_ecc_corr),
      .ev_ecc_uncorr (ev_ecc_uncorr),
      .ev_zero_rd    (ev_zero_rd),
      .ev_err_page   (ev_err_page),
      .port_idle     (port_idle),
      .mc_idle       (mc_idle)
  );

  // ==========================================================================
  // Host ports
  // ==========================================================================

  hic_port #(
      .ERR_DROP_W(DropW)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_awid       (s0_awid),
      .s0_awaddr     (s0_awaddr),
      .s0_awlen      (s0_awlen),
      .s0_awsize     (s0_awsize),
      .s0_awburst    (s0_awburst),
      .s0_awlock     (s0_awlock),
      .s0_awcache    (s0_awcache),
      .s0_awprot     (s0_awprot),
      .s0_awqos      (s0_awqos),
      .s0_awvalid    (s0_awvalid),
      .s0_awready    (s0_awready),
      .s0_wdata      (s0_wdata),
      .s0_wstrb      (s0_wstrb),
      .s0_wlast      (s0_wlast),
      .s0_wvalid     (s0_wvalid),
      .s0_wready     (s0_wready),
      .s0_bid        (s0_bid),
      .s0_bresp      (s0_bresp),
      .s0_bvalid     (s0_bvalid),
      .s0_bready     (s0_bready),
      .s0_arid       (s0_arid),
      .s0_araddr     (s0_araddr),
      .s0_arlen      (s0_arlen),
      .s0_arsize     (s0_arsize),
      .s0_arburst    (s0_arburst),
      .s0_arlock     (s0_arlock),
      .s0_arcache    (s0_arcache),
      .s0_arprot     (s0_arprot),
      .s0_arqos      (s0_arqos),
      .s0_arvalid    (s0_arvalid),
      .s0_arready    (s0_arready),
      .s0_rid        (s0_rid),
      .s0_rdata      (s0_rdata),
      .s0_rresp      (s0_rresp),
      .s0_rlast      (s0_rlast),
      .s0_rvalid     (s0_rvalid),
      .s0_rready     (s0_rready),
      .s1_awid       (s1_awid),
      .s1_awaddr     (s1_awaddr),
      .s1_awlen      (s1_awlen),
      .s1_awsize     (s1_awsize),
      .s1_awburst    (s1_awburst),
      .s1_awlock     (s1_awlock),
      .s1_awcache    (s1_awcache),
      .s1_awprot     (s1_awprot),
      .s1_awqos      (s1_awqos),
      .s1_awvalid    (s1_awvalid),
      .s1_awready    (s1_awready),
      .s1_wdata      (s1_wdata),
      .s1_wstrb      (s1_wstrb),
      .s1_wlast      (s1_wlast),
      .s1_wvalid     (s1_wvalid),
      .s1_wready     (s1_wready),
      .s1_bid        (s1_bid),
      .s1_bresp      (s1_bresp),
      .s1_bvalid     (s1_bvalid),
      .s1_bready     (s1_bready),
      .s1_arid       (s1_arid),
      .s1_araddr     (s1_araddr),
      .s1_arlen      (s1_arlen),
      .s1_arsize     (s1_arsize),
      .s1_arburst    (s1_arburst),
      .s1_arlock     (s1_arlock),
      .s1_arcache    (s1_arcache),
      .s1_arprot     (s1_arprot),
      .s1_arqos      (s1_arqos),
      .s1_arvalid    (s1_arvalid),
      .s1_arready    (s1_arready),
      .s1_rid        (s1_rid),
      .s1_rdata      (s1_rdata),
      .s1_rresp      (s1_rresp),
      .s1_rlast      (s1_rlast),
      .s1_rvalid     (s1_rvalid),
      .s1_rready     (s1_rready),
      .lq_valid      (lq_valid),
      .lq_ready      (lq_ready),
      .lq_line       (lq_line),
      .lq_tag        (lq_tag),
      .pc_valid      (pc_valid),
      .pc_tag        (pc_tag),
      .pc_resp       (pc_resp),
      .pc_zero       (pc_zero),
      .rr_valid      (rr_valid),
      .rr_slot       (rr_slot),
      .rr_data       (rr_data),
      .rr_resp       (rr_resp),
      .br_valid      (br_valid),
      .br_slot       (br_slot),
      .br_resp       (br_resp),
      .wd_req        (wd_req),
      .wd_slot       (wd_slot),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .err_valid     (port_err_valid),
      .err_rec       (port_err_rec),
      .err_drop      (port_err_drop),
      .ev_rd_lines   (ev_rd_lines),
      .ev_wr_lines   (ev_wr_lines),
      .ev_host_err   (ev_host_err),
      .port_idle     (port_idle)
  );

  // ==========================================================================
  // Metadata cache
  // ==========================================================================

  hic_mcache u_mcache (
      .clk          (clk),
      .rst_n        (rst_n),
      .lq_valid     (lq_valid),
      .lq_ready     (lq_ready),
      .lq_line      (lq_line),
      .lq_tag       (lq_tag),
      .dp_valid     (dp_valid),
      .dp_tag       (dp_tag),
      .dp_line      (dp_line),
      .dp_kind      (dp_kind),
      .dp_entry     (dp_entry),
      .dp_ready     (dp_ready),
      .mr_valid     (mr_valid),
      .mr_ready     (mr_ready),
      .mr_addr      (mr_addr),
      .mr_src       (mr_src),
      .mw_valid     (mw_valid),
      .mw_ready     (mw_ready),
      .mw_addr      (mw_addr),
      .mw_src       (mw_src),
      .mw_data      (mw_data),
      .mw_strb      (mw_strb),
      .mrr_valid    (mrr_valid),
      .mrr_src      (mrr_src),
      .mrr_data     (mrr_data),
      .mrr_resp     (mrr_resp),
      .mbr_valid    (mbr_valid),
      .mbr_src      (mbr_src),
      .mbr_resp     (mbr_resp),
      .cfg_tt_base  (cfg_tt_base),
      .err_valid    (mc_err_valid),
      .err_rec      (mc_err_rec),
      .err_drop     (mc_err_drop),
      .ev_meta_hit  (ev_meta_hit),
      .ev_meta_miss (ev_meta_miss),
      .ev_meta_wb   (ev_meta_wb),
      .ev_ecc_corr  (ev_ecc_corr),
      .ev_ecc_uncorr(ev_ecc_uncorr),
      .mc_idle      (mc_idle)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  hic_lock #(
      .ERR_DROP_W(DropW)
  ) u_lock (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_valid    (dp_valid),
      .dp_tag      (dp_tag),
      .dp_line     (dp_line),
      .dp_kind     (dp_kind),
      .dp_entry    (dp_entry),
      .dp_ready    (dp_ready),
      .dq_valid    (dq_valid),
      .dq_write    (dq_write),
      .dq_addr     (dq_addr),
      .dq_tag      (dq_tag),
      .dq_ready    (dq_ready),
      .pc_valid    (pc_valid),
      .pc_tag      (pc_tag),
      .pc_resp     (pc_resp),
      .pc_zero     (pc_zero),
      .cfg_mgd_base(cfg_mgd_base),
      .err_valid   (lk_err_valid),
      .err_rec     (lk_err_rec),
      .err_drop    (lk_err_drop),
      .ev_zero_rd  (ev_zero_rd),
      .ev_err_page (ev_err_page)
  );

  // ==========================================================================
  // Downstream arbiter
  // ==========================================================================

  hic_arb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .dq_valid  (dq_valid),
      .dq_write  (dq_write),
      .dq_addr   (dq_addr),
      .dq_tag    (dq_tag),
      .dq_ready  (dq_ready),
      .mr_valid  (mr_valid),
      .mr_ready  (mr_ready),
      .mr_addr   (mr_addr),
      .mr_src    (mr_src),
      .mw_valid  (mw_valid),
      .mw_ready  (mw_ready),
      .mw_addr   (mw_addr),
      .mw_src    (mw_src),
      .mw_data   (mw_data),
      .mw_strb   (mw_strb),
      .mrr_valid (mrr_valid),
      .mrr_src   (mrr_src),
      .mrr_data  (mrr_data),
      .mrr_resp  (mrr_resp),
      .mbr_valid (mbr_valid),
      .mbr_src   (mbr_src),
      .mbr_resp  (mbr_resp),
      .rr_valid  (rr_valid),
      .rr_slot   (rr_slot),
      .rr_data   (rr_data),
      .rr_resp   (rr_resp),
      .br_valid  (br_valid),
      .br_slot   (br_slot),
      .br_resp   (br_resp),
      .wd_req    (wd_req),
      .wd_slot   (wd_slot),
      .wd_data   (wd_data),
      .wd_strb   (wd_strb),
      .m0_awid   (m0_awid),
      .m0_awaddr (m0_awaddr),
      .m0_awlen  (m0_awlen),
      .m0_awsize (m0_awsize),
      .m0_awburst(m0_awburst),
      .m0_awlock (m0_awlock),
      .m0_awcache(m0_awcache),
      .m0_awprot (m0_awprot),
      .m0_awqos  (m0_awqos),
      .m0_awvalid(m0_awvalid),
      .m0_awready(m0_awready),
      .m0_wdata  (m0_wdata),
      .m0_wstrb  (m0_wstrb),
      .m0_wlast  (m0_wlast),
      .m0_wvalid (m0_wvalid),
      .m0_wready (m0_wready),
      .m0_bid    (m0_bid),
      .m0_bresp  (m0_bresp),
      .m0_bvalid (m0_bvalid),
      .m0_bready (m0_bready),
      .m0_arid   (m0_arid),
      .m0_araddr (m0_araddr),
      .m0_arlen  (m0_arlen),
      .m0_arsize (m0_arsize),
      .m0_arburst(m0_arburst),
      .m0_arlock (m0_arlock),
      .m0_arcache(m0_arcache),
      .m0_arprot (m0_arprot),
      .m0_arqos  (m0_arqos),
      .m0_arvalid(m0_arvalid),
      .m0_arready(m0_arready),
      .m0_rid    (m0_rid),
      .m0_rdata  (m0_rdata),
      .m0_rresp  (m0_rresp),
      .m0_rlast  (m0_rlast),
      .m0_rvalid (m0_rvalid),
      .m0_rready (m0_rready),
      .m1_awid   (m1_awid),
      .m1_awaddr (m1_awaddr),
      .m1_awlen  (m1_awlen),
      .m1_awsize (m1_awsize),
      .m1_awburst(m1_awburst),
      .m1_awlock (m1_awlock),
      .m1_awcache(m1_awcache),
      .m1_awprot (m1_awprot),
      .m1_awqos  (m1_awqos),
      .m1_awvalid(m1_awvalid),
      .m1_awready(m1_awready),
      .m1_wdata  (m1_wdata),
      .m1_wstrb  (m1_wstrb),
      .m1_wlast  (m1_wlast),
      .m1_wvalid (m1_wvalid),
      .m1_wready (m1_wready),
      .m1_bid    (m1_bid),
      .m1_bresp  (m1_bresp),
      .m1_bvalid (m1_bvalid),
      .m1_bready (m1_bready),
      .m1_arid   (m1_arid),
      .m1_araddr (m1_araddr),
      .m1_arlen  (m1_arlen),
      .m1_arsize (m1_arsize),
      .m1_arburst(m1_arburst),
      .m1_arlock (m1_arlock),
      .m1_arcache(m1_arcache),
      .m1_arprot (m1_arprot),
      .m1_arqos  (m1_arqos),
      .m1_arvalid(m1_arvalid),
      .m1_arready(m1_arready),
      .m1_rid    (m1_rid),
      .m1_rdata  (m1_rdata),
      .m1_rresp  (m1_rresp),
      .m1_rlast  (m1_rlast),
      .m1_rvalid (m1_rvalid),
      .m1_rready (m1_rready)
  );

  // ==========================================================================
  // Far port and interrupt
  // ==========================================================================

  // The far tier and the interrupt sources are not built yet, so the far
  // port stays idle and irq stays low in both variants.
  assign m_far_awid = {`HIC_ID_W{1'b0}};
  assign m_far_awaddr = {`HIC_ADDR_W{1'b0}};
  assign m_far_awlen = 8'd1;
  assign m_far_awsize = 3'd5;
  assign m_far_awburst = `HIC_BURST_INCR;
  assign m_far_awlock = 1'b0;
  assign m_far_awcache = 4'b0011;
  assign m_far_awprot = 3'd0;
  assign m_far_awqos = 4'd0;
  assign m_far_awvalid = 1'b0;
  assign m_far_wdata = {`HIC_FAR_DATA_W{1'b0}};
  assign m_far_wstrb = {`HIC_FAR_STRB_W{1'b0}};
  assign m_far_wlast = 1'b0;
  assign m_far_wvalid = 1'b0;
  assign m_far_bready = 1'b0;
  assign m_far_arid = {`HIC_ID_W{1'b0}};
  assign m_far_araddr = {`HIC_ADDR_W{1'b0}};
  assign m_far_arlen = 8'd1;
  assign m_far_arsize = 3'd5;
  assign m_far_arburst = `HIC_BURST_INCR;
  assign m_far_arlock = 1'b0;
  assign m_far_arcache = 4'b0011;
  assign m_far_arprot = 3'd0;
  assign m_far_arqos = 4'd0;
  assign m_far_arvalid = 1'b0;
  assign m_far_rready = 1'b0;
  assign irq = 1'b0;

endmodule
