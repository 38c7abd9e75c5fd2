// ============================================================================
// hic_core.v : units and their interconnect
// ============================================================================

`include "hic_defs.vh"

module hic_core #(
    parameter integer FAR_EN             = 0,
    parameter integer EPOCH_CYCLES_RESET = 1000000,
    parameter integer RD_SLOTS           = `HIC_RD_SLOTS,
    parameter integer WR_SLOTS           = `HIC_WR_SLOTS,
    parameter integer MC_SETS            = `HIC_MC_SETS,
    parameter integer MC_MSHRS           = `HIC_MC_MSHRS,
    parameter integer MC_WBUF            = `HIC_MC_WBUF,
    parameter integer COMP_ENGINES       = 4,
    parameter integer DECOMP_ENGINES     = 4,
    parameter integer LOCK_ENTRIES       = `HIC_LK_ENTRIES,
    parameter integer LOCK_RESERVE       = `HIC_LK_DEMAND_RESERVE,
    parameter integer COPY_TASKS         = 64,
    parameter integer COPY_SLOTS         = 64,
    parameter integer DJ_JOBS            = 32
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
  localparam integer CtxW = $clog2(LOCK_ENTRIES);
  localparam integer TaskW = $clog2(COPY_TASKS);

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
  wire [Streams-1:0] lq_full;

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
  wire mc_err_host;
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

  // policy and epochs
  wire [31:0] cfg_alloc_timeout;
  wire cfg_far_online;
  wire [7:0] pol_promote_th;
  wire [7:0] pol_demote_th;
  wire [3:0] pol_sample_rate;
  wire [15:0] pol_demote_budget;
  wire [`HIC_IDX_W-1:0] pol_frame_low_wm;
  wire [`HIC_IDX_W-1:0] pol_frame_high_wm;
  wire [3:0] pol_en;
  wire [31:0] epoch;
  wire epoch_tick;

  // commands and status
  wire cmd_valid;
  wire cmd_ready;
  wire [`HIC_CMD_REC_W-1:0] cmd_rec;
  wire cpl_valid;
  wire cpl_ready;
  wire [`HIC_CPL_REC_W-1:0] cpl_rec;
  wire st_busy;
  wire [`HIC_IDX_W-1:0] st_pool_limit;
  wire st_gap;
  wire [1:0] st_far;
  wire far_draining = (st_far == `HIC_FAR_DRAINING);
  wire mig_idle;
  wire far_idle;
  wire mig_err_valid;
  wire [`HIC_ERR_W-1:0] mig_err_rec;
  wire [DropW-1:0] mig_err_drop;
  wire far_err_valid;
  wire [`HIC_ERR_W-1:0] far_err_rec;
  wire [DropW-1:0] far_err_drop;

  // error lanes after the ID resolution of hic_port: mcache, lock, far
  wire [3-1:0] res_err_valid;
  wire [3*`HIC_ERR_W-1:0] res_err_rec;
  wire [3*DropW-1:0] res_err_drop;

  // compare stage and dispatch of operations
  wire [Banks-1:0] cq_valid;
  wire [Banks*`HIC_PAGE_W-1:0] cq_page;
  wire [Banks*`HIC_LINE_IN_PAGE_W-1:0] cq_line;
  wire [Banks*`HIC_TAG_W-1:0] cq_tag;
  wire [Banks*`HIC_OP_W-1:0] dp_op;
  wire [Banks*CtxW-1:0] dp_ctx;
  wire [Banks*`HIC_MK_W-1:0] dp_mkind;
  wire [Banks*`HIC_PAYLOAD_W-1:0] dp_new;
  wire [Banks-1:0] dp_miss;
  wire [Banks-1:0] dp_full;
  wire [Banks-1:0] dw_valid;
  wire [Banks*`HIC_PAYLOAD_W-1:0] dw_entry;

  // replays of held requests
  wire [Banks-1:0] lr_valid;
  wire [Banks-1:0] lr_ready;
  wire [Banks*`HIC_LINE_W-1:0] lr_line;
  wire [Banks*`HIC_TAG_W-1:0] lr_tag;
  wire [Banks-1:0] lr_full;

  // migration operations and results
  wire [Banks-1:0] mo_valid;
  wire [Banks-1:0] mo_ready;
  wire [Banks*`HIC_OP_W-1:0] mo_code;
  wire [Banks*`HIC_PAGE_W-1:0] mo_page;
  wire [Banks*CtxW-1:0] mo_ctx;
  wire [Banks*`HIC_MK_W-1:0] mo_kind;
  wire [Banks*`HIC_PAYLOAD_W-1:0] mo_entry;
  wire [Banks-1:0] mres_valid;
  wire [Banks*CtxW-1:0] mres_ctx;
  wire [Banks*`HIC_OP_W-1:0] mres_code;
  wire [Banks*`HIC_OS_W-1:0] mres_status;
  wire [Banks*`HIC_PAYLOAD_W-1:0] mres_entry;
  wire [Banks-1:0] fe_valid;
  wire [Banks*`HIC_PAGE_W-1:0] fe_page;
  wire [Banks-1:0] wf_valid;

  // heat samples, updates and candidates
  wire [Banks-1:0] hs_valid;
  wire [Banks*`HIC_PAGE_W-1:0] hs_page;
  wire [Banks-1:0] hot_valid;
  wire [Banks*`HIC_PAGE_W-1:0] hot_page;
  wire [Banks-1:0] ho_valid;
  wire [Banks-1:0] ho_ready;
  wire [Banks*`HIC_PAGE_W-1:0] ho_page;
  wire hc_demote_valid;
  wire hc_demote_ready;
  wire [`HIC_PAGE_W-1:0] hc_demote_page;
  wire hc_promote_valid;
  wire hc_promote_ready;
  wire [`HIC_PAGE_W-1:0] hc_promote_page;

  // range commands of the cache
  wire mc_cmd_valid;
  wire mc_cmd_ready;
  wire mc_cmd_flush;
  wire [`HIC_PAGE_W-1:0] mc_cmd_page;
  wire [`HIC_PAGE_W-1:0] mc_cmd_count;
  wire mc_cmd_done;
  wire [1:0] mc_cmd_status;
  wire [`HIC_PAGE_W-1:0] mc_cmd_result;

  // demand promotes and decompress-only reads
  wire fd_valid;
  wire [`HIC_IDX_W-1:0] fd_frame;
  wire fd_free;
  wire fd_pop;
  wire fd_want;
  wire [LOCK_ENTRIES-1:0] ctx_waited;
  wire [LOCK_ENTRIES-1:0] ctx_active;
  wire ps_valid;
  wire demand_open;
  wire [CtxW-1:0] ps_ctx;
  wire [`HIC_MK_W-1:0] ps_kind;
  wire [`HIC_PAGE_W-1:0] ps_page;
  wire [`HIC_PAYLOAD_W-1:0] ps_entry;
  wire [`HIC_IDX_W-1:0] ps_frame;
  wire ps_trig;
  wire [`HIC_TAG_W-1:0] ps_tag;
  wire [`HIC_LINE_IN_PAGE_W-1:0] ps_line;
  wire dj_valid;
  wire dj_ready;
  wire [`HIC_PAGE_W-1:0] dj_page;
  wire [`HIC_PAYLOAD_W-1:0] dj_entry;
  wire [`HIC_TAG_W-1:0] dj_tag;
  wire [`HIC_LINE_IN_PAGE_W-1:0] dj_line;

  // forwarded lines
  wire mig_fr_valid;
  wire mig_fr_ready;
  wire [`HIC_TAG_W-1:0] mig_fr_tag;
  wire [`HIC_DATA_W-1:0] mig_fr_data;
  wire [1:0] mig_fr_resp;
  wire fr_valid;
  wire fr_ready;
  wire [`HIC_TAG_W-1:0] fr_tag;
  wire [`HIC_DATA_W-1:0] fr_data;
  wire [1:0] fr_resp;

  // demand far lines and their write completions
  wire fh_valid;
  wire fh_ready;
  wire fh_write;
  wire [`HIC_LINE_W-1:0] fh_addr;
  wire [`HIC_LINE_W-1:0] fh_line;
  wire [`HIC_TAG_W-1:0] fh_tag;
  wire fb_valid;
  wire [`HIC_TAG_W-1:0] fb_tag;
  wire [1:0] fb_resp;

  // copy lines and grace periods
  wire lc_valid;
  wire lc_ready;
  wire [CtxW-1:0] lc_ctx;
  wire [`HIC_LINE_IN_PAGE_W-1:0] lc_line;
  wire lc_redo;
  wire lcr_valid;
  wire [CtxW-1:0] lcr_ctx;
  wire [`HIC_LINE_IN_PAGE_W-1:0] lcr_line;
  wire lcr_go;
  wire ld_valid;
  wire [CtxW-1:0] ld_ctx;
  wire [`HIC_LINE_IN_PAGE_W-1:0] ld_line;
  wire ld_ok;
  wire gp_req;
  wire [3:0] gp_count;
  wire gp_frame_req;
  wire [3:0] gp_frame_count;

  // disabled ranges and the running INIT
  wire ini_valid;
  wire [`HIC_PAGE_W-1:0] ini_first;
  wire [`HIC_PAGE_W-1:0] ini_count;
  wire [3:0] dis_valid;
  wire [4*`HIC_PAGE_W-1:0] dis_first;
  wire [4*`HIC_PAGE_W-1:0] dis_count;

  // migration data
  wire gr_valid;
  wire gr_ready;
  wire [`HIC_LINE_W-1:0] gr_addr;
  wire [`HIC_SLOT_W-1:0] gr_slot;
  wire grr_valid;
  wire [`HIC_SLOT_W-1:0] grr_slot;
  wire [`HIC_DATA_W-1:0] grr_data;
  wire [1:0] grr_resp;
  wire gw_valid;
  wire gw_ready;
  wire [`HIC_LINE_W-1:0] gw_addr;
  wire [`HIC_SLOT_W-1:0] gw_slot;
  wire [`HIC_DATA_W-1:0] gw_data;
  wire [`HIC_STRB_W-1:0] gw_strb;
  wire gbr_valid;
  wire [`HIC_SLOT_W-1:0] gbr_slot;
  wire [1:0] gbr_resp;

  // compressor
  wire cj_valid;
  wire cj_ready;
  wire [CtxW-1:0] cj_ctx;
  wire ci_valid;
  wire ci_ready;
  wire [CtxW-1:0] ci_ctx;
  wire [`HIC_DATA_W-1:0] ci_data;
  wire co_valid;
  wire co_ready;
  wire [CtxW-1:0] co_ctx;
  wire [5:0] co_index;
  wire [`HIC_DATA_W-1:0] co_data;
  wire cs_valid;
  wire [CtxW-1:0] cs_ctx;
  wire [`HIC_CS_W-1:0] cs_status;
  wire [`HIC_BLOCK_LEN_W-1:0] cs_length;
  wire cx_valid;
  wire [CtxW-1:0] cx_ctx;

  // decompressor
  wire xj_valid;
  wire xj_ready;
  wire [TaskW-1:0] xj_job;
  wire [`HIC_BLOCK_LEN_W-1:0] xj_length;
  wire xj_demand;
  wire xj_spare;
  wire [COPY_TASKS-1:0] xj_urgent;
  wire xi_valid;
  wire xi_ready;
  wire [TaskW-1:0] xi_job;
  wire [`HIC_DATA_W-1:0] xi_data;
  wire xo_valid;
  wire xo_ready;
  wire [TaskW-1:0] xo_job;
  wire [`HIC_LINE_IN_PAGE_W-1:0] xo_line;
  wire [`HIC_DATA_W-1:0] xo_data;
  wire xs_valid;
  wire [TaskW-1:0] xs_job;
  wire xs_ok;
  wire [`HIC_MAL_W-1:0] xs_reason;

  // allocator
  wire aq_valid;
  wire aq_ready;
  wire [`HIC_POOL_W-1:0] aq_pool;
  wire aq_walker;
  wire ar_valid;
  wire [`HIC_POOL_W-1:0] ar_pool;
  wire ar_ok;
  wire [`HIC_IDX_W-1:0] ar_index;
  wire af_valid;
  wire af_ready;
  wire [`HIC_POOL_W-1:0] af_pool;
  wire [`HIC_IDX_W-1:0] af_index;
  wire ab_valid;
  wire ab_ready;
  wire [`HIC_POOL_W-1:0] ab_pool;
  wire [`HIC_IDX_W-1:0] ab_bound;
  wire ax_valid;
  wire [`HIC_IDX_W-1:0] ax_first;
  wire [`HIC_IDX_W-1:0] ax_count;
  wire [1:0] al_op;
  wire al_busy;
  wire [`HIC_IDX_W-1:0] al_frames;
  wire [`HIC_IDX_W-1:0] al_reserve;
  wire frame_recover;

  // metadata requesters ahead of the multiplexer
  wire cache_mr_valid;
  wire cache_mr_ready;
  wire [`HIC_LINE_W-1:0] cache_mr_addr;
  wire [`HIC_DSRC_W-1:0] cache_mr_src;
  wire cache_mw_valid;
  wire cache_mw_ready;
  wire [`HIC_LINE_W-1:0] cache_mw_addr;
  wire [`HIC_DSRC_W-1:0] cache_mw_src;
  wire [`HIC_DATA_W-1:0] cache_mw_data;
  wire [`HIC_STRB_W-1:0] cache_mw_strb;
  wire cache_mrr_valid;
  wire cache_mbr_valid;
  wire alloc_mr_valid;
  wire alloc_mr_ready;
  wire [`HIC_LINE_W-1:0] alloc_mr_addr;
  wire [`HIC_DSRC_W-1:0] alloc_mr_src;
  wire alloc_mw_valid;
  wire alloc_mw_ready;
  wire [`HIC_LINE_W-1:0] alloc_mw_addr;
  wire [`HIC_DSRC_W-1:0] alloc_mw_src;
  wire [`HIC_DATA_W-1:0] alloc_mw_data;
  wire [`HIC_STRB_W-1:0] alloc_mw_strb;
  wire alloc_mrr_valid;
  wire alloc_mbr_valid;
  wire wm_valid;
  wire wm_ready;
  wire [`HIC_LINE_W-1:0] wm_addr;
  wire [`HIC_DSRC_W-1:0] wm_src;
  wire wmr_valid;
  wire sw_valid;
  wire sw_ready;
  wire [`HIC_LINE_W-1:0] sw_addr;
  wire [`HIC_DSRC_W-1:0] sw_src;
  wire swr_valid;
  wire [`HIC_DSRC_W-1:0] meta_mrr_src;
  wire [`HIC_DATA_W-1:0] meta_mrr_data;
  wire [1:0] meta_mrr_resp;
  wire [`HIC_DSRC_W-1:0] meta_mbr_src;
  wire [1:0] meta_mbr_resp;

  // write data fetch of the arbiter
  wire [Ports-1:0] arb_wd_req;
  wire [Ports*`HIC_WSLOT_W-1:0] arb_wd_slot;

  // far-tier migration lines
  wire fq_valid;
  wire fq_ready;
  wire fq_write;
  wire [`HIC_LINE_W-1:0] fq_addr;
  wire [`HIC_SLOT_W-1:0] fq_slot;
  wire [`HIC_DATA_W-1:0] fq_data;
  wire fqr_valid;
  wire fqr_ready;
  wire [`HIC_SLOT_W-1:0] fqr_slot;
  wire [`HIC_DATA_W-1:0] fqr_data;
  wire [1:0] fqr_resp;
  wire fqb_valid;
  wire [`HIC_SLOT_W-1:0] fqb_slot;
  wire [1:0] fqb_resp;

  // ==========================================================================
  // Reset distribution
  // ==========================================================================

  // Every unit and the glue logic take their reset through a gate of their
  // own, so the net of rst_n reaches a few gates rather than the reset of
  // every flop of the block.
  wire cfg_rst_n;
  wire port_rst_n;
  wire mcache_rst_n;
  wire lock_rst_n;
  wire arb_rst_n;
  wire mig_rst_n;
  wire comp_rst_n;
  wire decomp_rst_n;
  wire alloc_rst_n;
  wire heat_rst_n;
  wire glue_rst_n;

  hic_reset u_cfg_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(cfg_rst_n)
  );

  hic_reset u_port_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(port_rst_n)
  );

  hic_reset u_mcache_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(mcache_rst_n)
  );

  hic_reset u_lock_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(lock_rst_n)
  );

  hic_reset u_arb_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(arb_rst_n)
  );

  hic_reset u_mig_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(mig_rst_n)
  );

  hic_reset u_comp_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(comp_rst_n)
  );

  hic_reset u_decomp_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(decomp_rst_n)
  );

  hic_reset u_alloc_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(alloc_rst_n)
  );

  hic_reset u_heat_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(heat_rst_n)
  );

  hic_reset u_glue_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(glue_rst_n)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  hic_cfg #(
      .FAR_EN            (FAR_EN),
      .ERR_DROP_W        (DropW),
      .EPOCH_CYCLES_RESET(EPOCH_CYCLES_RESET)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (cfg_rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .cfg_enable       (cfg_enable),
      .cfg_host_pages   (cfg_host_pages),
      .cfg_tt_base      (cfg_tt_base),
      .cfg_cbmp_base    (cfg_cbmp_base),
      .cfg_fbmp_base    (cfg_fbmp_base),
      .cfg_mgd_base     (cfg_mgd_base),
      .cfg_mgd_chunks   (cfg_mgd_chunks),
      .cfg_pool_limit   (cfg_pool_limit),
      .cfg_far_base     (cfg_far_base),
      .cfg_far_frames   (cfg_far_frames),
      .cfg_alloc_timeout(cfg_alloc_timeout),
      .cfg_far_online   (cfg_far_online),
      .pol_promote_th   (pol_promote_th),
      .pol_demote_th    (pol_demote_th),
      .pol_sample_rate  (pol_sample_rate),
      .pol_demote_budget(pol_demote_budget),
      .pol_frame_low_wm (pol_frame_low_wm),
      .pol_frame_high_wm(pol_frame_high_wm),
      .pol_en           (pol_en),
      .epoch            (epoch),
      .epoch_tick       (epoch_tick),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_rec          (cmd_rec),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_rec          (cpl_rec),
      .st_busy          (st_busy),
      .st_pool_limit    (st_pool_limit),
      .st_gap           (st_gap),
      .st_far           (st_far),
      .port_err_valid   (port_err_valid),
      .port_err_rec     (port_err_rec),
      .port_err_drop    (port_err_drop),
      .mc_err_valid     (res_err_valid[0]),
      .mc_err_rec       (res_err_rec[0*`HIC_ERR_W+:`HIC_ERR_W]),
      .mc_err_drop      (res_err_drop[0*DropW+:DropW]),
      .lk_err_valid     (res_err_valid[1]),
      .lk_err_rec       (res_err_rec[1*`HIC_ERR_W+:`HIC_ERR_W]),
      .lk_err_drop      (res_err_drop[1*DropW+:DropW]),
      .mig_err_valid    (mig_err_valid),
      .mig_err_rec      (mig_err_rec),
      .mig_err_drop     (mig_err_drop),
      .far_err_valid    (res_err_valid[2]),
      .far_err_rec      (res_err_rec[2*`HIC_ERR_W+:`HIC_ERR_W]),
      .far_err_drop     (res_err_drop[2*DropW+:DropW]),
      .ev_rd_lines      (ev_rd_lines),
      .ev_wr_lines      (ev_wr_lines),
      .ev_host_err      (ev_host_err),
      .ev_meta_hit      (ev_meta_hit),
      .ev_meta_miss     (ev_meta_miss),
      .ev_meta_wb       (ev_meta_wb),
      .ev_ecc_corr      (ev_ecc_corr),
      .ev_ecc_uncorr    (ev_ecc_uncorr),
      .ev_zero_rd       (ev_zero_rd),
      .ev_err_page      (ev_err_page),
      .port_idle        (port_idle),
      .mc_idle          (mc_idle),
      .mig_idle         (mig_idle),
      .far_idle         (far_idle),
      .irq              (irq)
  );

  // ==========================================================================
  // Host ports
  // ==========================================================================

  hic_port #(
      .ERR_DROP_W(DropW),
      .RD_SLOTS  (RD_SLOTS),
      .WR_SLOTS  (WR_SLOTS)
  ) u_port (
      .clk           (clk),
      .rst_n         (port_rst_n),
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
      .lq_full       (lq_full),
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
      .fr_valid      (fr_valid),
      .fr_ready      (fr_ready),
      .fr_tag        (fr_tag),
      .fr_data       (fr_data),
      .fr_resp       (fr_resp),
      .fb_valid      (fb_valid),
      .fb_tag        (fb_tag),
      .fb_resp       (fb_resp),
      .wd_req        (wd_req),
      .wd_slot       (wd_slot),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .ir_valid      ({far_err_valid, lk_err_valid, mc_err_valid}),
      .ir_rec        ({far_err_rec, lk_err_rec, mc_err_rec}),
      .ir_host       ({2'b11, mc_err_host}),
      .ir_drop       ({far_err_drop, lk_err_drop, {{(DropW - 1) {1'b0}}, mc_err_drop}}),
      .ir_res_valid  (res_err_valid),
      .ir_res_rec    (res_err_rec),
      .ir_res_drop   (res_err_drop),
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

  hic_mcache #(
      .SETS (MC_SETS),
      .MSHRS(MC_MSHRS),
      .WBUF (MC_WBUF),
      .CTX_W(CtxW)
  ) u_mcache (
      .clk          (clk),
      .rst_n        (mcache_rst_n),
      .lq_valid     (lq_valid),
      .lq_ready     (lq_ready),
      .lq_line      (lq_line),
      .lq_tag       (lq_tag),
      .lq_full      (lq_full),
      .lr_valid     (lr_valid),
      .lr_ready     (lr_ready),
      .lr_line      (lr_line),
      .lr_tag       (lr_tag),
      .lr_full      (lr_full),
      .mo_valid     (mo_valid),
      .mo_ready     (mo_ready),
      .mo_code      (mo_code),
      .mo_page      (mo_page),
      .mo_ctx       (mo_ctx),
      .mo_kind      (mo_kind),
      .mo_entry     (mo_entry),
      .ho_valid     (ho_valid),
      .ho_ready     (ho_ready),
      .ho_page      (ho_page),
      .cq_valid     (cq_valid),
      .cq_page      (cq_page),
      .cq_line      (cq_line),
      .cq_tag       (cq_tag),
      .dp_valid     (dp_valid),
      .dp_tag       (dp_tag),
      .dp_line      (dp_line),
      .dp_kind      (dp_kind),
      .dp_entry     (dp_entry),
      .dp_op        (dp_op),
      .dp_ctx       (dp_ctx),
      .dp_mkind     (dp_mkind),
      .dp_new       (dp_new),
      .dp_miss      (dp_miss),
      .dp_full      (dp_full),
      .dp_ready     (dp_ready),
      .dw_valid     (dw_valid),
      .dw_entry     (dw_entry),
      .fe_valid     (fe_valid),
      .fe_page      (fe_page),
      .wf_valid     (wf_valid),
      .mc_cmd_valid (mc_cmd_valid),
      .mc_cmd_ready (mc_cmd_ready),
      .mc_cmd_flush (mc_cmd_flush),
      .mc_cmd_page  (mc_cmd_page),
      .mc_cmd_count (mc_cmd_count),
      .mc_cmd_done  (mc_cmd_done),
      .mc_cmd_status(mc_cmd_status),
      .mc_cmd_result(mc_cmd_result),
      .mr_valid     (cache_mr_valid),
      .mr_ready     (cache_mr_ready),
      .mr_addr      (cache_mr_addr),
      .mr_src       (cache_mr_src),
      .mw_valid     (cache_mw_valid),
      .mw_ready     (cache_mw_ready),
      .mw_addr      (cache_mw_addr),
      .mw_src       (cache_mw_src),
      .mw_data      (cache_mw_data),
      .mw_strb      (cache_mw_strb),
      .mrr_valid    (cache_mrr_valid),
      .mrr_src      (meta_mrr_src),
      .mrr_data     (meta_mrr_data),
      .mrr_resp     (meta_mrr_resp),
      .mbr_valid    (cache_mbr_valid),
      .mbr_src      (meta_mbr_src),
      .mbr_resp     (meta_mbr_resp),
      .cfg_tt_base  (cfg_tt_base),
      .err_valid    (mc_err_valid),
      .err_rec      (mc_err_rec),
      .err_host     (mc_err_host),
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

  // While a walk recovers frames, reads of compressed pages start no promote
  // and parked reads are released to decompress-only jobs, so the frames that
  // demotion frees go to the walk and to writes, which cannot do without one.
  wire [3:0] lock_pol_en = {pol_en[3:2], pol_en[1] && !frame_recover, pol_en[0]};
  wire lock_fd_free = fd_free && !frame_recover;

  hic_lock #(
      .ERR_DROP_W(DropW),
      .FAR_EN    (FAR_EN),
      .ENTRIES   (LOCK_ENTRIES),
      .CTX_W     (CtxW)
  ) u_lock (
      .clk              (clk),
      .rst_n            (lock_rst_n),
      .cq_valid         (cq_valid),
      .cq_page          (cq_page),
      .cq_line          (cq_line),
      .cq_tag           (cq_tag),
      .dp_valid         (dp_valid),
      .dp_tag           (dp_tag),
      .dp_line          (dp_line),
      .dp_kind          (dp_kind),
      .dp_entry         (dp_entry),
      .dp_op            (dp_op),
      .dp_ctx           (dp_ctx),
      .dp_mkind         (dp_mkind),
      .dp_new           (dp_new),
      .dp_miss          (dp_miss),
      .dp_full          (dp_full),
      .dp_ready         (dp_ready),
      .dw_valid         (dw_valid),
      .dw_entry         (dw_entry),
      .lr_valid         (lr_valid),
      .lr_ready         (lr_ready),
      .lr_line          (lr_line),
      .lr_tag           (lr_tag),
      .lr_full          (lr_full),
      .mres_valid       (mres_valid),
      .mres_ctx         (mres_ctx),
      .mres_code        (mres_code),
      .mres_status      (mres_status),
      .mres_entry       (mres_entry),
      .fd_valid         (fd_valid),
      .fd_frame         (fd_frame),
      .fd_free          (lock_fd_free),
      .fd_pop           (fd_pop),
      .fd_want          (fd_want),
      .ctx_waited       (ctx_waited),
      .ps_valid         (ps_valid),
      .ps_ctx           (ps_ctx),
      .ps_kind          (ps_kind),
      .ps_page          (ps_page),
      .ps_entry         (ps_entry),
      .ps_frame         (ps_frame),
      .ps_trig          (ps_trig),
      .ps_tag           (ps_tag),
      .ps_line          (ps_line),
      .demand_open      (demand_open),
      .ctx_active       (ctx_active),
      .dj_valid         (dj_valid),
      .dj_ready         (dj_ready),
      .dj_page          (dj_page),
      .dj_entry         (dj_entry),
      .dj_tag           (dj_tag),
      .dj_line          (dj_line),
      .lc_valid         (lc_valid),
      .lc_ready         (lc_ready),
      .lc_ctx           (lc_ctx),
      .lc_line          (lc_line),
      .lc_redo          (lc_redo),
      .lcr_valid        (lcr_valid),
      .lcr_ctx          (lcr_ctx),
      .lcr_line         (lcr_line),
      .lcr_go           (lcr_go),
      .ld_valid         (ld_valid),
      .ld_ctx           (ld_ctx),
      .ld_line          (ld_line),
      .ld_ok            (ld_ok),
      .gp_req           (gp_req),
      .gp_count         (gp_count),
      .gp_frame_req     (gp_frame_req),
      .gp_frame_count   (gp_frame_count),
      .hs_valid         (hs_valid),
      .hs_page          (hs_page),
      .hot_valid        (hot_valid),
      .hot_page         (hot_page),
      .fr_valid         (fr_valid),
      .fr_ready         (fr_ready),
      .fr_tag           (fr_tag),
      .rr_valid         (rr_valid),
      .rr_slot          (rr_slot),
      .br_valid         (br_valid),
      .br_slot          (br_slot),
      .fb_valid         (fb_valid),
      .fb_tag           (fb_tag),
      .dq_valid         (dq_valid),
      .dq_write         (dq_write),
      .dq_addr          (dq_addr),
      .dq_tag           (dq_tag),
      .dq_ready         (dq_ready),
      .fh_valid         (fh_valid),
      .fh_ready         (fh_ready),
      .fh_write         (fh_write),
      .fh_addr          (fh_addr),
      .fh_line          (fh_line),
      .fh_tag           (fh_tag),
      .pc_valid         (pc_valid),
      .pc_tag           (pc_tag),
      .pc_resp          (pc_resp),
      .pc_zero          (pc_zero),
      .pol_en           (lock_pol_en),
      .pol_promote_th   (pol_promote_th),
      .far_draining     (far_draining),
      .epoch            (epoch),
      .cfg_alloc_timeout(cfg_alloc_timeout),
      .dis_valid        (dis_valid),
      .dis_first        (dis_first),
      .dis_count        (dis_count),
      .ini_valid        (ini_valid),
      .ini_first        (ini_first),
      .ini_count        (ini_count),
      .cfg_mgd_base     (cfg_mgd_base),
      .err_valid        (lk_err_valid),
      .err_rec          (lk_err_rec),
      .err_drop         (lk_err_drop),
      .ev_zero_rd       (ev_zero_rd),
      .ev_err_page      (ev_err_page)
  );

  // ==========================================================================
  // Downstream arbiter
  // ==========================================================================

  hic_arb u_arb (
      .clk       (clk),
      .rst_n     (arb_rst_n),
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
      .gr_valid  (gr_valid),
      .gr_ready  (gr_ready),
      .gr_addr   (gr_addr),
      .gr_slot   (gr_slot),
      .gw_valid  (gw_valid),
      .gw_ready  (gw_ready),
      .gw_addr   (gw_addr),
      .gw_slot   (gw_slot),
      .gw_data   (gw_data),
      .gw_strb   (gw_strb),
      .grr_valid (grr_valid),
      .grr_slot  (grr_slot),
      .grr_data  (grr_data),
      .grr_resp  (grr_resp),
      .gbr_valid (gbr_valid),
      .gbr_slot  (gbr_slot),
      .gbr_resp  (gbr_resp),
      .rr_valid  (rr_valid),
      .rr_slot   (rr_slot),
      .rr_data   (rr_data),
      .rr_resp   (rr_resp),
      .br_valid  (br_valid),
      .br_slot   (br_slot),
      .br_resp   (br_resp),
      .wd_req    (arb_wd_req),
      .wd_slot   (arb_wd_slot),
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
  // Table line guard
  // ==========================================================================

  // The walker and the heat sweep read table lines that the cache may be
  // writing back. A read waits while a write-back of its line is presented or
  // in flight, and a write-back waits while a read of its line is in flight or
  // was presented earlier. A write-back also waits for an earlier write-back
  // of the other half of its line, and a fill and a write-back of the two
  // halves of one line wait for each other in the same way. No two accesses
  // to one line are then in flight with one of them a write, and a presented
  // request is never withdrawn.
  localparam integer WriteSources = 32;
  localparam integer ScanSources = 16;

  reg [WriteSources-1:0] guard_write_busy_reg;
  reg [`HIC_LINE_W-1:0] guard_write_line_reg[0:WriteSources-1];
  reg [ScanSources-1:0] guard_read_busy_reg;
  reg [`HIC_LINE_W-1:0] guard_read_line_reg[0:ScanSources-1];
  reg [WriteSources-1:0] guard_fill_busy_reg;
  reg [`HIC_LINE_W-1:0] guard_fill_line_reg[0:WriteSources-1];
  reg wm_waiting_reg;
  reg sw_waiting_reg;
  reg fill_waiting_reg;

  reg wm_hit_write;
  reg sw_hit_write;
  reg cache_hit_read;
  reg cache_hit_write;
  reg fill_hit_write;
  reg cache_hit_fill;

  always @(*) begin : b_guard_compare
    integer index;
    wm_hit_write = 1'b0;
    sw_hit_write = 1'b0;
    cache_hit_read = 1'b0;
    cache_hit_write = 1'b0;
    fill_hit_write = 1'b0;
    cache_hit_fill = 1'b0;
    for (index = 0; index < WriteSources; index = index + 1) begin
      if (guard_write_busy_reg[index] && (guard_write_line_reg[index] == cache_mr_addr)) begin
        fill_hit_write = 1'b1;
      end
      if (guard_fill_busy_reg[index] && (guard_fill_line_reg[index] == cache_mw_addr)) begin
        cache_hit_fill = 1'b1;
      end
      if (guard_write_busy_reg[index] && (guard_write_line_reg[index] == cache_mw_addr)) begin
        cache_hit_write = 1'b1;
      end
      if (guard_write_busy_reg[index] && (guard_write_line_reg[index] == wm_addr)) begin
        wm_hit_write = 1'b1;
      end
      if (guard_write_busy_reg[index] && (guard_write_line_reg[index] == sw_addr)) begin
        sw_hit_write = 1'b1;
      end
    end
    for (index = 0; index < ScanSources; index = index + 1) begin
      if (guard_read_busy_reg[index] && (guard_read_line_reg[index] == cache_mw_addr)) begin
        cache_hit_read = 1'b1;
      end
    end
  end

  wire wm_blocked = !wm_waiting_reg &&
      (wm_hit_write || (cache_mw_valid && (cache_mw_addr == wm_addr)));
  wire sw_blocked = !sw_waiting_reg &&
      (sw_hit_write || (cache_mw_valid && (cache_mw_addr == sw_addr)));
  wire fill_blocked = !fill_waiting_reg &&
      (fill_hit_write || (cache_mw_valid && (cache_mw_addr == cache_mr_addr)));
  wire cache_blocked = cache_hit_read || cache_hit_write || cache_hit_fill ||
      (cache_mr_valid && fill_waiting_reg && (cache_mr_addr == cache_mw_addr)) ||
      (wm_valid && wm_waiting_reg && (wm_addr == cache_mw_addr)) ||
      (sw_valid && sw_waiting_reg && (sw_addr == cache_mw_addr));

  wire wm_go = wm_valid && !wm_blocked;
  wire sw_go = sw_valid && !sw_blocked;
  wire cache_mw_go = cache_mw_valid && !cache_blocked;
  wire cache_mr_go = cache_mr_valid && !fill_blocked;

  always @(posedge clk) begin
    if (!glue_rst_n) begin
      guard_write_busy_reg <= {WriteSources{1'b0}};
      guard_read_busy_reg  <= {ScanSources{1'b0}};
      wm_waiting_reg       <= 1'b0;
      sw_waiting_reg       <= 1'b0;
      guard_fill_busy_reg  <= {WriteSources{1'b0}};
      fill_waiting_reg     <= 1'b0;
    end else begin
      fill_waiting_reg <= cache_mr_go && !cache_mr_ready;
      if (cache_mrr_valid) begin
        guard_fill_busy_reg[meta_mrr_src[4:0]] <= 1'b0;
      end
      if (cache_mr_go && cache_mr_ready) begin
        guard_fill_busy_reg[cache_mr_src[4:0]] <= 1'b1;
      end
      wm_waiting_reg <= wm_go && !wm_ready;
      sw_waiting_reg <= sw_go && !sw_ready;
      if (cache_mbr_valid) begin
        guard_write_busy_reg[meta_mbr_src[4:0]] <= 1'b0;
      end
      if (cache_mw_go && cache_mw_ready) begin
        guard_write_busy_reg[cache_mw_src[4:0]] <= 1'b1;
      end
      if (wmr_valid || swr_valid) begin
        guard_read_busy_reg[meta_mrr_src[3:0]] <= 1'b0;
      end
      if (wm_go && wm_ready) begin
        guard_read_busy_reg[wm_src[3:0]] <= 1'b1;
      end
      if (sw_go && sw_ready) begin
        guard_read_busy_reg[sw_src[3:0]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cache_mw_go && cache_mw_ready) begin
      guard_write_line_reg[cache_mw_src[4:0]] <= cache_mw_addr;
    end
    if (cache_mr_go && cache_mr_ready) begin
      guard_fill_line_reg[cache_mr_src[4:0]] <= cache_mr_addr;
    end
    if (wm_go && wm_ready) begin
      guard_read_line_reg[wm_src[3:0]] <= wm_addr;
    end
    if (sw_go && sw_ready) begin
      guard_read_line_reg[sw_src[3:0]] <= sw_addr;
    end
  end

  // ==========================================================================
  // Metadata multiplexer
  // ==========================================================================

  hic_meta_mux u_meta_mux (
      .clk            (clk),
      .rst_n          (glue_rst_n),
      .cache_mr_valid (cache_mr_go),
      .cache_mr_ready (cache_mr_ready),
      .cache_mr_addr  (cache_mr_addr),
      .cache_mr_src   (cache_mr_src),
      .cache_mw_valid (cache_mw_go),
      .cache_mw_ready (cache_mw_ready),
      .cache_mw_addr  (cache_mw_addr),
      .cache_mw_src   (cache_mw_src),
      .cache_mw_data  (cache_mw_data),
      .cache_mw_strb  (cache_mw_strb),
      .cache_mrr_valid(cache_mrr_valid),
      .cache_mbr_valid(cache_mbr_valid),
      .alloc_mr_valid (alloc_mr_valid),
      .alloc_mr_ready (alloc_mr_ready),
      .alloc_mr_addr  (alloc_mr_addr),
      .alloc_mr_src   (alloc_mr_src),
      .alloc_mw_valid (alloc_mw_valid),
      .alloc_mw_ready (alloc_mw_ready),
      .alloc_mw_addr  (alloc_mw_addr),
      .alloc_mw_src   (alloc_mw_src),
      .alloc_mw_data  (alloc_mw_data),
      .alloc_mw_strb  (alloc_mw_strb),
      .alloc_mrr_valid(alloc_mrr_valid),
      .alloc_mbr_valid(alloc_mbr_valid),
      .walk_mr_valid  (wm_go),
      .walk_mr_ready  (wm_ready),
      .walk_mr_addr   (wm_addr),
      .walk_mr_src    (wm_src),
      .walk_mw_valid  (1'b0),
      .walk_mw_ready  (),
      .walk_mw_addr   ({`HIC_LINE_W{1'b0}}),
      .walk_mw_src    ({`HIC_DSRC_W{1'b0}}),
      .walk_mw_data   ({`HIC_DATA_W{1'b0}}),
      .walk_mw_strb   ({`HIC_STRB_W{1'b0}}),
      .walk_mrr_valid (wmr_valid),
      .walk_mbr_valid (),
      .heat_mr_valid  (sw_go),
      .heat_mr_ready  (sw_ready),
      .heat_mr_addr   (sw_addr),
      .heat_mr_src    (sw_src),
      .heat_mw_valid  (1'b0),
      .heat_mw_ready  (),
      .heat_mw_addr   ({`HIC_LINE_W{1'b0}}),
      .heat_mw_src    ({`HIC_DSRC_W{1'b0}}),
      .heat_mw_data   ({`HIC_DATA_W{1'b0}}),
      .heat_mw_strb   ({`HIC_STRB_W{1'b0}}),
      .heat_mrr_valid (swr_valid),
      .heat_mbr_valid (),
      .s_mrr_src      (meta_mrr_src),
      .s_mrr_data     (meta_mrr_data),
      .s_mrr_resp     (meta_mrr_resp),
      .s_mbr_src      (meta_mbr_src),
      .s_mbr_resp     (meta_mbr_resp),
      .m_mr_valid     (mr_valid),
      .m_mr_ready     (mr_ready),
      .m_mr_addr      (mr_addr),
      .m_mr_src       (mr_src),
      .m_mw_valid     (mw_valid),
      .m_mw_ready     (mw_ready),
      .m_mw_addr      (mw_addr),
      .m_mw_src       (mw_src),
      .m_mw_data      (mw_data),
      .m_mw_strb      (mw_strb),
      .m_mrr_valid    (mrr_valid),
      .m_mrr_src      (mrr_src),
      .m_mrr_data     (mrr_data),
      .m_mrr_resp     (mrr_resp),
      .m_mbr_valid    (mbr_valid),
      .m_mbr_src      (mbr_src),
      .m_mbr_resp     (mbr_resp)
  );

  // ==========================================================================
  // Migration engine
  // ==========================================================================

  hic_mig #(
      .FAR_EN    (FAR_EN),
      .ERR_DROP_W(DropW),
      .CONTEXTS  (LOCK_ENTRIES),
      .RESERVE   (LOCK_RESERVE),
      .TASKS     (COPY_TASKS),
      .SLOTS     (COPY_SLOTS),
      .DJ_JOBS   (DJ_JOBS),
      .CTX_W     (CtxW),
      .TASK_W    (TaskW)
  ) u_mig (
      .clk              (clk),
      .rst_n            (mig_rst_n),
      .mo_valid         (mo_valid),
      .mo_ready         (mo_ready),
      .mo_code          (mo_code),
      .mo_page          (mo_page),
      .mo_ctx           (mo_ctx),
      .mo_kind          (mo_kind),
      .mo_entry         (mo_entry),
      .mres_valid       (mres_valid),
      .mres_ctx         (mres_ctx),
      .mres_code        (mres_code),
      .mres_status      (mres_status),
      .mres_entry       (mres_entry),
      .fe_valid         (fe_valid),
      .fe_page          (fe_page),
      .wf_valid         (wf_valid),
      .ps_valid         (ps_valid),
      .ps_ctx           (ps_ctx),
      .ps_kind          (ps_kind),
      .ps_page          (ps_page),
      .ps_entry         (ps_entry),
      .ps_frame         (ps_frame),
      .ps_trig          (ps_trig),
      .ps_tag           (ps_tag),
      .ps_line          (ps_line),
      .demand_open      (demand_open),
      .ctx_active       (ctx_active),
      .dj_valid         (dj_valid),
      .dj_ready         (dj_ready),
      .dj_page          (dj_page),
      .dj_entry         (dj_entry),
      .dj_tag           (dj_tag),
      .dj_line          (dj_line),
      .fr_valid         (mig_fr_valid),
      .fr_ready         (mig_fr_ready),
      .fr_tag           (mig_fr_tag),
      .fr_data          (mig_fr_data),
      .fr_resp          (mig_fr_resp),
      .lc_valid         (lc_valid),
      .lc_ready         (lc_ready),
      .lc_ctx           (lc_ctx),
      .lc_line          (lc_line),
      .lc_redo          (lc_redo),
      .lcr_valid        (lcr_valid),
      .lcr_ctx          (lcr_ctx),
      .lcr_line         (lcr_line),
      .lcr_go           (lcr_go),
      .ld_valid         (ld_valid),
      .ld_ctx           (ld_ctx),
      .ld_line          (ld_line),
      .ld_ok            (ld_ok),
      .ctx_waited       (ctx_waited),
      .gp_req           (gp_req),
      .gp_count         (gp_count),
      .gp_frame_req     (gp_frame_req),
      .gp_frame_count   (gp_frame_count),
      .gr_valid         (gr_valid),
      .gr_ready         (gr_ready),
      .gr_addr          (gr_addr),
      .gr_slot          (gr_slot),
      .grr_valid        (grr_valid),
      .grr_slot         (grr_slot),
      .grr_data         (grr_data),
      .grr_resp         (grr_resp),
      .gw_valid         (gw_valid),
      .gw_ready         (gw_ready),
      .gw_addr          (gw_addr),
      .gw_slot          (gw_slot),
      .gw_data          (gw_data),
      .gw_strb          (gw_strb),
      .gbr_valid        (gbr_valid),
      .gbr_slot         (gbr_slot),
      .gbr_resp         (gbr_resp),
      .cj_valid         (cj_valid),
      .cj_ready         (cj_ready),
      .cj_ctx           (cj_ctx),
      .ci_valid         (ci_valid),
      .ci_ready         (ci_ready),
      .ci_ctx           (ci_ctx),
      .ci_data          (ci_data),
      .co_valid         (co_valid),
      .co_ready         (co_ready),
      .co_ctx           (co_ctx),
      .co_index         (co_index),
      .co_data          (co_data),
      .cs_valid         (cs_valid),
      .cs_ctx           (cs_ctx),
      .cs_status        (cs_status),
      .cs_length        (cs_length),
      .cx_valid         (cx_valid),
      .cx_ctx           (cx_ctx),
      .xj_valid         (xj_valid),
      .xj_ready         (xj_ready),
      .xj_job           (xj_job),
      .xj_length        (xj_length),
      .xj_demand        (xj_demand),
      .xj_spare         (xj_spare),
      .xj_urgent        (xj_urgent),
      .xi_valid         (xi_valid),
      .xi_ready         (xi_ready),
      .xi_job           (xi_job),
      .xi_data          (xi_data),
      .xo_valid         (xo_valid),
      .xo_ready         (xo_ready),
      .xo_job           (xo_job),
      .xo_line          (xo_line),
      .xo_data          (xo_data),
      .xs_valid         (xs_valid),
      .xs_job           (xs_job),
      .xs_ok            (xs_ok),
      .xs_reason        (xs_reason),
      .aq_valid         (aq_valid),
      .aq_ready         (aq_ready),
      .aq_pool          (aq_pool),
      .aq_walker        (aq_walker),
      .ar_valid         (ar_valid),
      .ar_pool          (ar_pool),
      .ar_ok            (ar_ok),
      .ar_index         (ar_index),
      .af_valid         (af_valid),
      .af_ready         (af_ready),
      .af_pool          (af_pool),
      .af_index         (af_index),
      .ab_valid         (ab_valid),
      .ab_ready         (ab_ready),
      .ab_pool          (ab_pool),
      .ab_bound         (ab_bound),
      .ax_valid         (ax_valid),
      .ax_first         (ax_first),
      .ax_count         (ax_count),
      .al_op            (al_op),
      .al_busy          (al_busy),
      .al_frames        (al_frames),
      .al_reserve       (al_reserve),
      .frame_recover    (frame_recover),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_rec          (cmd_rec),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_rec          (cpl_rec),
      .st_busy          (st_busy),
      .st_pool_limit    (st_pool_limit),
      .st_gap           (st_gap),
      .st_far           (st_far),
      .mig_idle         (mig_idle),
      .dis_valid        (dis_valid),
      .dis_first        (dis_first),
      .dis_count        (dis_count),
      .ini_valid        (ini_valid),
      .ini_first        (ini_first),
      .ini_count        (ini_count),
      .mc_cmd_valid     (mc_cmd_valid),
      .mc_cmd_ready     (mc_cmd_ready),
      .mc_cmd_flush     (mc_cmd_flush),
      .mc_cmd_page      (mc_cmd_page),
      .mc_cmd_count     (mc_cmd_count),
      .mc_cmd_done      (mc_cmd_done),
      .mc_cmd_status    (mc_cmd_status),
      .mc_cmd_result    (mc_cmd_result),
      .wm_valid         (wm_valid),
      .wm_ready         (wm_ready),
      .wm_addr          (wm_addr),
      .wm_src           (wm_src),
      .wmr_valid        (wmr_valid),
      .wmr_src          (meta_mrr_src),
      .wmr_data         (meta_mrr_data),
      .wmr_resp         (meta_mrr_resp),
      .hc_demote_valid  (hc_demote_valid),
      .hc_demote_ready  (hc_demote_ready),
      .hc_demote_page   (hc_demote_page),
      .hc_promote_valid (hc_promote_valid),
      .hc_promote_ready (hc_promote_ready),
      .hc_promote_page  (hc_promote_page),
      .pol_demote_budget(pol_demote_budget),
      .pol_frame_low_wm (pol_frame_low_wm),
      .pol_frame_high_wm(pol_frame_high_wm),
      .pol_en           (pol_en),
      .pol_demote_th    (pol_demote_th),
      .epoch_low        (epoch[7:0]),
      .epoch_tick       (epoch_tick),
      .cfg_enable       (cfg_enable),
      .cfg_host_pages   (cfg_host_pages),
      .cfg_tt_base      (cfg_tt_base),
      .cfg_mgd_base     (cfg_mgd_base),
      .cfg_mgd_chunks   (cfg_mgd_chunks),
      .cfg_pool_limit   (cfg_pool_limit),
      .cfg_far_frames   (cfg_far_frames),
      .cfg_far_online   (cfg_far_online),
      .fq_valid         (fq_valid),
      .fq_ready         (fq_ready),
      .fq_write         (fq_write),
      .fq_addr          (fq_addr),
      .fq_slot          (fq_slot),
      .fq_data          (fq_data),
      .fqr_valid        (fqr_valid),
      .fqr_ready        (fqr_ready),
      .fqr_slot         (fqr_slot),
      .fqr_data         (fqr_data),
      .fqr_resp         (fqr_resp),
      .fqb_valid        (fqb_valid),
      .fqb_slot         (fqb_slot),
      .fqb_resp         (fqb_resp),
      .err_valid        (mig_err_valid),
      .err_rec          (mig_err_rec),
      .err_drop         (mig_err_drop)
  );

  // ==========================================================================
  // Engines
  // ==========================================================================

  hic_comp #(
      .ENGINES(COMP_ENGINES),
      .CTX_W  (CtxW)
  ) u_comp (
      .clk      (clk),
      .rst_n    (comp_rst_n),
      .cj_valid (cj_valid),
      .cj_ready (cj_ready),
      .cj_ctx   (cj_ctx),
      .ci_valid (ci_valid),
      .ci_ready (ci_ready),
      .ci_ctx   (ci_ctx),
      .ci_data  (ci_data),
      .co_valid (co_valid),
      .co_ready (co_ready),
      .co_ctx   (co_ctx),
      .co_index (co_index),
      .co_data  (co_data),
      .cs_valid (cs_valid),
      .cs_ctx   (cs_ctx),
      .cs_status(cs_status),
      .cs_length(cs_length),
      .cx_valid (cx_valid),
      .cx_ctx   (cx_ctx)
  );

  hic_decomp #(
      .ENGINES(DECOMP_ENGINES),
      .JOB_W  (TaskW)
  ) u_decomp (
      .clk      (clk),
      .rst_n    (decomp_rst_n),
      .xj_valid (xj_valid),
      .xj_ready (xj_ready),
      .xj_job   (xj_job),
      .xj_length(xj_length),
      .xj_demand(xj_demand),
      .xj_spare (xj_spare),
      .xj_urgent(xj_urgent),
      .xi_valid (xi_valid),
      .xi_ready (xi_ready),
      .xi_job   (xi_job),
      .xi_data  (xi_data),
      .xo_valid (xo_valid),
      .xo_ready (xo_ready),
      .xo_job   (xo_job),
      .xo_line  (xo_line),
      .xo_data  (xo_data),
      .xs_valid (xs_valid),
      .xs_job   (xs_job),
      .xs_ok    (xs_ok),
      .xs_reason(xs_reason)
  );

  // ==========================================================================
  // Allocator
  // ==========================================================================

  hic_alloc #(
      .FAR_EN(FAR_EN)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (alloc_rst_n),
      .cfg_cbmp_base (cfg_cbmp_base),
      .cfg_fbmp_base (cfg_fbmp_base),
      .cfg_mgd_chunks(cfg_mgd_chunks),
      .cfg_pool_limit(cfg_pool_limit),
      .cfg_far_frames(cfg_far_frames),
      .cfg_enable    (cfg_enable),
      .aq_valid      (aq_valid),
      .aq_ready      (aq_ready),
      .aq_pool       (aq_pool),
      .aq_walker     (aq_walker),
      .ar_valid      (ar_valid),
      .ar_pool       (ar_pool),
      .ar_ok         (ar_ok),
      .ar_index      (ar_index),
      .af_valid      (af_valid),
      .af_ready      (af_ready),
      .af_pool       (af_pool),
      .af_index      (af_index),
      .ab_valid      (ab_valid),
      .ab_ready      (ab_ready),
      .ab_pool       (ab_pool),
      .ab_bound      (ab_bound),
      .ax_valid      (ax_valid),
      .ax_first      (ax_first),
      .ax_count      (ax_count),
      .al_op         (al_op),
      .al_busy       (al_busy),
      .al_frames     (al_frames),
      .al_reserve    (al_reserve),
      .fd_valid      (fd_valid),
      .fd_frame      (fd_frame),
      .fd_free       (fd_free),
      .fd_pop        (fd_pop),
      .fd_want       (fd_want),
      .mr_valid      (alloc_mr_valid),
      .mr_ready      (alloc_mr_ready),
      .mr_addr       (alloc_mr_addr),
      .mr_src        (alloc_mr_src),
      .mw_valid      (alloc_mw_valid),
      .mw_ready      (alloc_mw_ready),
      .mw_addr       (alloc_mw_addr),
      .mw_src        (alloc_mw_src),
      .mw_data       (alloc_mw_data),
      .mw_strb       (alloc_mw_strb),
      .mrr_valid     (alloc_mrr_valid),
      .mrr_src       (meta_mrr_src),
      .mrr_data      (meta_mrr_data),
      .mrr_resp      (meta_mrr_resp),
      .mbr_valid     (alloc_mbr_valid),
      .mbr_src       (meta_mbr_src),
      .mbr_resp      (meta_mbr_resp)
  );

  // ==========================================================================
  // Access tracking
  // ==========================================================================

  // Frame recovery of a paused walk sweeps for demote candidates.
  wire [3:0] heat_pol_en = pol_en | {3'b000, frame_recover};

  // The bank pipelines take valid/ready requests that stay until accepted,
  // so a heat update is never withdrawn here.
  hic_heat #(
      .FAR_EN     (FAR_EN),
      .HOLD_CYCLES(0)
  ) u_heat (
      .clk             (clk),
      .rst_n           (heat_rst_n),
      .hs_valid        (hs_valid),
      .hs_page         (hs_page),
      .hot_valid       (hot_valid),
      .hot_page        (hot_page),
      .ho_valid        (ho_valid),
      .ho_ready        (ho_ready),
      .ho_page         (ho_page),
      .sw_valid        (sw_valid),
      .sw_ready        (sw_ready),
      .sw_addr         (sw_addr),
      .sw_src          (sw_src),
      .swr_valid       (swr_valid),
      .swr_src         (meta_mrr_src),
      .swr_data        (meta_mrr_data),
      .swr_resp        (meta_mrr_resp),
      .hc_demote_valid (hc_demote_valid),
      .hc_demote_ready (hc_demote_ready),
      .hc_demote_page  (hc_demote_page),
      .hc_promote_valid(hc_promote_valid),
      .hc_promote_ready(hc_promote_ready),
      .hc_promote_page (hc_promote_page),
      .pol_promote_th  (pol_promote_th),
      .pol_demote_th   (pol_demote_th),
      .pol_sample_rate (pol_sample_rate),
      .pol_en          (heat_pol_en),
      .epoch           (epoch),
      .epoch_tick      (epoch_tick),
      .cfg_enable      (cfg_enable),
      .cfg_tt_base     (cfg_tt_base),
      .cfg_host_pages  (cfg_host_pages)
  );

  // ==========================================================================
  // Far port
  // ==========================================================================

  generate
    if (FAR_EN != 0) begin : g_far
      wire far_fr_valid;
      wire far_fr_ready;
      wire [`HIC_TAG_W-1:0] far_fr_tag;
      wire [`HIC_DATA_W-1:0] far_fr_data;
      wire [1:0] far_fr_resp;
      wire far_wd_req;
      wire far_wd_port;
      wire [`HIC_WSLOT_W-1:0] far_wd_slot;
      wire [1:0] far_wd_busy;

      wire far_rst_n;

      hic_reset u_far_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .unit_rst_n(far_rst_n)
      );

      hic_far #(
          .ERR_DROP_W(DropW)
      ) u_far (
          .clk          (clk),
          .rst_n        (far_rst_n),
          .fh_valid     (fh_valid),
          .fh_ready     (fh_ready),
          .fh_write     (fh_write),
          .fh_addr      (fh_addr),
          .fh_line      (fh_line),
          .fh_tag       (fh_tag),
          .fw_req       (far_wd_req),
          .fw_port      (far_wd_port),
          .fw_slot      (far_wd_slot),
          .fw_busy      (far_wd_busy),
          .wd_data      (wd_data),
          .wd_strb      (wd_strb),
          .fr_valid     (far_fr_valid),
          .fr_ready     (far_fr_ready),
          .fr_tag       (far_fr_tag),
          .fr_data      (far_fr_data),
          .fr_resp      (far_fr_resp),
          .fb_valid     (fb_valid),
          .fb_tag       (fb_tag),
          .fb_resp      (fb_resp),
          .fq_valid     (fq_valid),
          .fq_ready     (fq_ready),
          .fq_write     (fq_write),
          .fq_addr      (fq_addr),
          .fq_slot      (fq_slot),
          .fq_data      (fq_data),
          .fqr_valid    (fqr_valid),
          .fqr_ready    (fqr_ready),
          .fqr_slot     (fqr_slot),
          .fqr_data     (fqr_data),
          .fqr_resp     (fqr_resp),
          .fqb_valid    (fqb_valid),
          .fqb_ready    (!gbr_valid),
          .fqb_slot     (fqb_slot),
          .fqb_resp     (fqb_resp),
          .cfg_far_base (cfg_far_base),
          .far_idle     (far_idle),
          .err_valid    (far_err_valid),
          .err_rec      (far_err_rec),
          .err_drop     (far_err_drop),
          .m_far_awid   (m_far_awid),
          .m_far_awaddr (m_far_awaddr),
          .m_far_awlen  (m_far_awlen),
          .m_far_awsize (m_far_awsize),
          .m_far_awburst(m_far_awburst),
          .m_far_awlock (m_far_awlock),
          .m_far_awcache(m_far_awcache),
          .m_far_awprot (m_far_awprot),
          .m_far_awqos  (m_far_awqos),
          .m_far_awvalid(m_far_awvalid),
          .m_far_awready(m_far_awready),
          .m_far_wdata  (m_far_wdata),
          .m_far_wstrb  (m_far_wstrb),
          .m_far_wlast  (m_far_wlast),
          .m_far_wvalid (m_far_wvalid),
          .m_far_wready (m_far_wready),
          .m_far_bid    (m_far_bid),
          .m_far_bresp  (m_far_bresp),
          .m_far_bvalid (m_far_bvalid),
          .m_far_bready (m_far_bready),
          .m_far_arid   (m_far_arid),
          .m_far_araddr (m_far_araddr),
          .m_far_arlen  (m_far_arlen),
          .m_far_arsize (m_far_arsize),
          .m_far_arburst(m_far_arburst),
          .m_far_arlock (m_far_arlock),
          .m_far_arcache(m_far_arcache),
          .m_far_arprot (m_far_arprot),
          .m_far_arqos  (m_far_arqos),
          .m_far_arvalid(m_far_arvalid),
          .m_far_arready(m_far_arready),
          .m_far_rid    (m_far_rid),
          .m_far_rdata  (m_far_rdata),
          .m_far_rresp  (m_far_rresp),
          .m_far_rlast  (m_far_rlast),
          .m_far_rvalid (m_far_rvalid),
          .m_far_rready (m_far_rready)
      );

      hic_far_fr u_far_fr (
          .clk         (clk),
          .rst_n       (glue_rst_n),
          .mig_fr_valid(mig_fr_valid),
          .mig_fr_ready(mig_fr_ready),
          .mig_fr_tag  (mig_fr_tag),
          .mig_fr_data (mig_fr_data),
          .mig_fr_resp (mig_fr_resp),
          .far_fr_valid(far_fr_valid),
          .far_fr_ready(far_fr_ready),
          .far_fr_tag  (far_fr_tag),
          .far_fr_data (far_fr_data),
          .far_fr_resp (far_fr_resp),
          .fr_valid    (fr_valid),
          .fr_ready    (fr_ready),
          .fr_tag      (fr_tag),
          .fr_data     (fr_data),
          .fr_resp     (fr_resp)
      );

      hic_far_wd u_far_wd (
          .arb_wd_req (arb_wd_req),
          .arb_wd_slot(arb_wd_slot),
          .far_wd_req (far_wd_req),
          .far_wd_port(far_wd_port),
          .far_wd_slot(far_wd_slot),
          .far_wd_busy(far_wd_busy),
          .wd_req     (wd_req),
          .wd_slot    (wd_slot)
      );
    end else begin : g_near
      // forwarded lines come from the migration engine alone
      assign fh_ready = 1'b0;
      assign fb_valid = 1'b0;
      assign fb_tag = {`HIC_TAG_W{1'b0}};
      assign fb_resp = 2'b00;
      assign fr_valid = mig_fr_valid;
      assign mig_fr_ready = fr_ready;
      assign fr_tag = mig_fr_tag;
      assign fr_data = mig_fr_data;
      assign fr_resp = mig_fr_resp;
      assign wd_req = arb_wd_req;
      assign wd_slot = arb_wd_slot;

      // no far tier
      assign far_idle = 1'b1;
      assign fq_ready = 1'b0;
      assign fqr_valid = 1'b0;
      assign fqr_slot = {`HIC_SLOT_W{1'b0}};
      assign fqr_data = {`HIC_DATA_W{1'b0}};
      assign fqr_resp = 2'b00;
      assign fqb_valid = 1'b0;
      assign fqb_slot = {`HIC_SLOT_W{1'b0}};
      assign fqb_resp = 2'b00;
      assign far_err_valid = 1'b0;
      assign far_err_rec = {`HIC_ERR_W{1'b0}};
      assign far_err_drop = {DropW{1'b0}};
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
    end
  endgenerate

endmodule
