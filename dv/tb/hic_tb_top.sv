// ============================================================================
// hic_tb_top.sv : top-level testbench and test runner
// ============================================================================

`timescale 1ps / 1ps

module hic_tb_top #(
    parameter int RD_SLOTS     = `HIC_RD_SLOTS,
    parameter int WR_SLOTS     = `HIC_WR_SLOTS,
    parameter int LOCK_ENTRIES = 32,
    parameter int LOCK_RESERVE = 8,
    parameter int COPY_TASKS   = 64,
    parameter int COPY_SLOTS   = 64,
    parameter int DJ_JOBS      = 32
);
  import hic_tb_pkg::*;

  localparam int ClkPeriodPs = 3000;
  localparam int WatchdogCycles = 20000;

  // --------------------------------------------------------------------------
  // Clock, reset and signals
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(ClkPeriodPs / 2) clk = ~clk;

  // The cycle count moves on the falling edge so that every block sampling
  // at the rising edge sees one value.
  always @(negedge clk) cycle++;

  logic [  7:0] s_awid      [2];
  logic [ 39:0] s_awaddr    [2];
  logic [  7:0] s_awlen     [2];
  logic [  2:0] s_awsize    [2];
  logic [  1:0] s_awburst   [2];
  logic         s_awlock    [2];
  logic [  3:0] s_awcache   [2];
  logic [  2:0] s_awprot    [2];
  logic [  3:0] s_awqos     [2];
  logic         s_awvalid   [2];
  logic         s_awready   [2];
  logic [511:0] s_wdata     [2];
  logic [ 63:0] s_wstrb     [2];
  logic         s_wlast     [2];
  logic         s_wvalid    [2];
  logic         s_wready    [2];
  logic [  7:0] s_bid       [2];
  logic [  1:0] s_bresp     [2];
  logic         s_bvalid    [2];
  logic         s_bready    [2];
  logic [  7:0] s_arid      [2];
  logic [ 39:0] s_araddr    [2];
  logic [  7:0] s_arlen     [2];
  logic [  2:0] s_arsize    [2];
  logic [  1:0] s_arburst   [2];
  logic         s_arlock    [2];
  logic [  3:0] s_arcache   [2];
  logic [  2:0] s_arprot    [2];
  logic [  3:0] s_arqos     [2];
  logic         s_arvalid   [2];
  logic         s_arready   [2];
  logic [  7:0] s_rid       [2];
  logic [511:0] s_rdata     [2];
  logic [  1:0] s_rresp     [2];
  logic         s_rlast     [2];
  logic         s_rvalid    [2];
  logic         s_rready    [2];
  logic [  7:0] m_awid      [2];
  logic [ 39:0] m_awaddr    [2];
  logic [  7:0] m_awlen     [2];
  logic [  2:0] m_awsize    [2];
  logic [  1:0] m_awburst   [2];
  logic         m_awlock    [2];
  logic [  3:0] m_awcache   [2];
  logic [  2:0] m_awprot    [2];
  logic [  3:0] m_awqos     [2];
  logic         m_awvalid   [2];
  logic         m_awready   [2];
  logic [511:0] m_wdata     [2];
  logic [ 63:0] m_wstrb     [2];
  logic         m_wlast     [2];
  logic         m_wvalid    [2];
  logic         m_wready    [2];
  logic [  7:0] m_bid       [2];
  logic [  1:0] m_bresp     [2];
  logic         m_bvalid    [2];
  logic         m_bready    [2];
  logic [  7:0] m_arid      [2];
  logic [ 39:0] m_araddr    [2];
  logic [  7:0] m_arlen     [2];
  logic [  2:0] m_arsize    [2];
  logic [  1:0] m_arburst   [2];
  logic         m_arlock    [2];
  logic [  3:0] m_arcache   [2];
  logic [  2:0] m_arprot    [2];
  logic [  3:0] m_arqos     [2];
  logic         m_arvalid   [2];
  logic         m_arready   [2];
  logic [  7:0] m_rid       [2];
  logic [511:0] m_rdata     [2];
  logic [  1:0] m_rresp     [2];
  logic         m_rlast     [2];
  logic         m_rvalid    [2];
  logic         m_rready    [2];
  logic [  7:0] far_awid;
  logic [ 39:0] far_awaddr;
  logic [  7:0] far_awlen;
  logic [  2:0] far_awsize;
  logic [  1:0] far_awburst;
  logic         far_awlock;
  logic [  3:0] far_awcache;
  logic [  2:0] far_awprot;
  logic [  3:0] far_awqos;
  logic         far_awvalid;
  logic         far_awready;
  logic [255:0] far_wdata;
  logic [ 31:0] far_wstrb;
  logic         far_wlast;
  logic         far_wvalid;
  logic         far_wready;
  logic [  7:0] far_bid;
  logic [  1:0] far_bresp;
  logic         far_bvalid;
  logic         far_bready;
  logic [  7:0] far_arid;
  logic [ 39:0] far_araddr;
  logic [  7:0] far_arlen;
  logic [  2:0] far_arsize;
  logic [  1:0] far_arburst;
  logic         far_arlock;
  logic [  3:0] far_arcache;
  logic [  2:0] far_arprot;
  logic [  3:0] far_arqos;
  logic         far_arvalid;
  logic         far_arready;
  logic [  7:0] far_rid;
  logic [255:0] far_rdata;
  logic [  1:0] far_rresp;
  logic         far_rlast;
  logic         far_rvalid;
  logic         far_rready;

  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic [  2:0] apb_pprot;
  logic         apb_pready;
  logic [ 31:0] apb_prdata;
  logic         apb_pslverr;
  logic         irq;

  logic [ 33:0] dram_r_line [2];
  logic [ 33:0] dram_b_line [2];
  logic [511:0] dram_b_data [2];
  logic [ 63:0] dram_b_strb [2];

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
`ifdef HIC_VARIANT_F
  `define HIC_TB_DUT hic_top_f
`else
  `define HIC_TB_DUT hic_top_n
`endif

  `HIC_TB_DUT #(
      .EPOCH_CYCLES_RESET(EPOCH_CYCLES_RESET),
      .RD_SLOTS          (RD_SLOTS),
      .WR_SLOTS          (WR_SLOTS),
      .LOCK_ENTRIES      (LOCK_ENTRIES),
      .LOCK_RESERVE      (LOCK_RESERVE),
      .COPY_TASKS        (COPY_TASKS),
      .COPY_SLOTS        (COPY_SLOTS),
      .DJ_JOBS           (DJ_JOBS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s0_awid(s_awid[0]),
      .s0_awaddr(s_awaddr[0]),
      .s0_awlen(s_awlen[0]),
      .s0_awsize(s_awsize[0]),
      .s0_awburst(s_awburst[0]),
      .s0_awlock(s_awlock[0]),
      .s0_awcache(s_awcache[0]),
      .s0_awprot(s_awprot[0]),
      .s0_awqos(s_awqos[0]),
      .s0_awvalid(s_awvalid[0]),
      .s0_awready(s_awready[0]),
      .s0_wdata(s_wdata[0]),
      .s0_wstrb(s_wstrb[0]),
      .s0_wlast(s_wlast[0]),
      .s0_wvalid(s_wvalid[0]),
      .s0_wready(s_wready[0]),
      .s0_bid(s_bid[0]),
      .s0_bresp(s_bresp[0]),
      .s0_bvalid(s_bvalid[0]),
      .s0_bready(s_bready[0]),
      .s0_arid(s_arid[0]),
      .s0_araddr(s_araddr[0]),
      .s0_arlen(s_arlen[0]),
      .s0_arsize(s_arsize[0]),
      .s0_arburst(s_arburst[0]),
      .s0_arlock(s_arlock[0]),
      .s0_arcache(s_arcache[0]),
      .s0_arprot(s_arprot[0]),
      .s0_arqos(s_arqos[0]),
      .s0_arvalid(s_arvalid[0]),
      .s0_arready(s_arready[0]),
      .s0_rid(s_rid[0]),
      .s0_rdata(s_rdata[0]),
      .s0_rresp(s_rresp[0]),
      .s0_rlast(s_rlast[0]),
      .s0_rvalid(s_rvalid[0]),
      .s0_rready(s_rready[0]),
      .s1_awid(s_awid[1]),
      .s1_awaddr(s_awaddr[1]),
      .s1_awlen(s_awlen[1]),
      .s1_awsize(s_awsize[1]),
      .s1_awburst(s_awburst[1]),
      .s1_awlock(s_awlock[1]),
      .s1_awcache(s_awcache[1]),
      .s1_awprot(s_awprot[1]),
      .s1_awqos(s_awqos[1]),
      .s1_awvalid(s_awvalid[1]),
      .s1_awready(s_awready[1]),
      .s1_wdata(s_wdata[1]),
      .s1_wstrb(s_wstrb[1]),
      .s1_wlast(s_wlast[1]),
      .s1_wvalid(s_wvalid[1]),
      .s1_wready(s_wready[1]),
      .s1_bid(s_bid[1]),
      .s1_bresp(s_bresp[1]),
      .s1_bvalid(s_bvalid[1]),
      .s1_bready(s_bready[1]),
      .s1_arid(s_arid[1]),
      .s1_araddr(s_araddr[1]),
      .s1_arlen(s_arlen[1]),
      .s1_arsize(s_arsize[1]),
      .s1_arburst(s_arburst[1]),
      .s1_arlock(s_arlock[1]),
      .s1_arcache(s_arcache[1]),
      .s1_arprot(s_arprot[1]),
      .s1_arqos(s_arqos[1]),
      .s1_arvalid(s_arvalid[1]),
      .s1_arready(s_arready[1]),
      .s1_rid(s_rid[1]),
      .s1_rdata(s_rdata[1]),
      .s1_rresp(s_rresp[1]),
      .s1_rlast(s_rlast[1]),
      .s1_rvalid(s_rvalid[1]),
      .s1_rready(s_rready[1]),
      .m0_awid(m_awid[0]),
      .m0_awaddr(m_awaddr[0]),
      .m0_awlen(m_awlen[0]),
      .m0_awsize(m_awsize[0]),
      .m0_awburst(m_awburst[0]),
      .m0_awlock(m_awlock[0]),
      .m0_awcache(m_awcache[0]),
      .m0_awprot(m_awprot[0]),
      .m0_awqos(m_awqos[0]),
      .m0_awvalid(m_awvalid[0]),
      .m0_awready(m_awready[0]),
      .m0_wdata(m_wdata[0]),
      .m0_wstrb(m_wstrb[0]),
      .m0_wlast(m_wlast[0]),
      .m0_wvalid(m_wvalid[0]),
      .m0_wready(m_wready[0]),
      .m0_bid(m_bid[0]),
      .m0_bresp(m_bresp[0]),
      .m0_bvalid(m_bvalid[0]),
      .m0_bready(m_bready[0]),
      .m0_arid(m_arid[0]),
      .m0_araddr(m_araddr[0]),
      .m0_arlen(m_arlen[0]),
      .m0_arsize(m_arsize[0]),
      .m0_arburst(m_arburst[0]),
      .m0_arlock(m_arlock[0]),
      .m0_arcache(m_arcache[0]),
      .m0_arprot(m_arprot[0]),
      .m0_arqos(m_arqos[0]),
      .m0_arvalid(m_arvalid[0]),
      .m0_arready(m_arready[0]),
      .m0_rid(m_rid[0]),
      .m0_rdata(m_rdata[0]),
      .m0_rresp(m_rresp[0]),
      .m0_rlast(m_rlast[0]),
      .m0_rvalid(m_rvalid[0]),
      .m0_rready(m_rready[0]),
      .m1_awid(m_awid[1]),
      .m1_awaddr(m_awaddr[1]),
      .m1_awlen(m_awlen[1]),
      .m1_awsize(m_awsize[1]),
      .m1_awburst(m_awburst[1]),
      .m1_awlock(m_awlock[1]),
      .m1_awcache(m_awcache[1]),
      .m1_awprot(m_awprot[1]),
      .m1_awqos(m_awqos[1]),
      .m1_awvalid(m_awvalid[1]),
      .m1_awready(m_awready[1]),
      .m1_wdata(m_wdata[1]),
      .m1_wstrb(m_wstrb[1]),
      .m1_wlast(m_wlast[1]),
      .m1_wvalid(m_wvalid[1]),
      .m1_wready(m_wready[1]),
      .m1_bid(m_bid[1]),
      .m1_bresp(m_bresp[1]),
      .m1_bvalid(m_bvalid[1]),
      .m1_bready(m_bready[1]),
      .m1_arid(m_arid[1]),
      .m1_araddr(m_araddr[1]),
      .m1_arlen(m_arlen[1]),
      .m1_arsize(m_arsize[1]),
      .m1_arburst(m_arburst[1]),
      .m1_arlock(m_arlock[1]),
      .m1_arcache(m_arcache[1]),
      .m1_arprot(m_arprot[1]),
      .m1_arqos(m_arqos[1]),
      .m1_arvalid(m_arvalid[1]),
      .m1_arready(m_arready[1]),
      .m1_rid(m_rid[1]),
      .m1_rdata(m_rdata[1]),
      .m1_rresp(m_rresp[1]),
      .m1_rlast(m_rlast[1]),
      .m1_rvalid(m_rvalid[1]),
      .m1_rready(m_rready[1]),
      .s_apb_psel(apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_pstrb(apb_pstrb),
      .s_apb_pprot(apb_pprot),
      .s_apb_pready(apb_pready),
      .s_apb_prdata(apb_prdata),
      .s_apb_pslverr(apb_pslverr),
`ifdef HIC_VARIANT_F
      .m_far_awid(far_awid),
      .m_far_awaddr(far_awaddr),
      .m_far_awlen(far_awlen),
      .m_far_awsize(far_awsize),
      .m_far_awburst(far_awburst),
      .m_far_awlock(far_awlock),
      .m_far_awcache(far_awcache),
      .m_far_awprot(far_awprot),
      .m_far_awqos(far_awqos),
      .m_far_awvalid(far_awvalid),
      .m_far_awready(far_awready),
      .m_far_wdata(far_wdata),
      .m_far_wstrb(far_wstrb),
      .m_far_wlast(far_wlast),
      .m_far_wvalid(far_wvalid),
      .m_far_wready(far_wready),
      .m_far_bid(far_bid),
      .m_far_bresp(far_bresp),
      .m_far_bvalid(far_bvalid),
      .m_far_bready(far_bready),
      .m_far_arid(far_arid),
      .m_far_araddr(far_araddr),
      .m_far_arlen(far_arlen),
      .m_far_arsize(far_arsize),
      .m_far_arburst(far_arburst),
      .m_far_arlock(far_arlock),
      .m_far_arcache(far_arcache),
      .m_far_arprot(far_arprot),
      .m_far_arqos(far_arqos),
      .m_far_arvalid(far_arvalid),
      .m_far_arready(far_arready),
      .m_far_rid(far_rid),
      .m_far_rdata(far_rdata),
      .m_far_rresp(far_rresp),
      .m_far_rlast(far_rlast),
      .m_far_rvalid(far_rvalid),
      .m_far_rready(far_rready),
`endif
      .irq(irq)
  );

  // --------------------------------------------------------------------------
  // Host agents and downstream models
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < 2; port++) begin : g_port
    hic_tb_host #(
        .PORT(port)
    ) u_host (
        .clk(clk),
        .rst_n(rst_n),
        .awid(s_awid[port]),
        .awaddr(s_awaddr[port]),
        .awlen(s_awlen[port]),
        .awsize(s_awsize[port]),
        .awburst(s_awburst[port]),
        .awlock(s_awlock[port]),
        .awvalid(s_awvalid[port]),
        .awready(s_awready[port]),
        .wdata(s_wdata[port]),
        .wstrb(s_wstrb[port]),
        .wlast(s_wlast[port]),
        .wvalid(s_wvalid[port]),
        .wready(s_wready[port]),
        .bvalid(s_bvalid[port]),
        .bready(s_bready[port]),
        .arid(s_arid[port]),
        .araddr(s_araddr[port]),
        .arlen(s_arlen[port]),
        .arsize(s_arsize[port]),
        .arburst(s_arburst[port]),
        .arlock(s_arlock[port]),
        .arvalid(s_arvalid[port]),
        .arready(s_arready[port]),
        .rvalid(s_rvalid[port]),
        .rready(s_rready[port])
    );

    // Attributes the block must ignore are driven at random.
    always @(posedge clk) begin
      s_awcache[port] <= 4'($urandom);
      s_awprot[port]  <= 3'($urandom);
      s_awqos[port]   <= 4'($urandom);
      s_arcache[port] <= 4'($urandom);
      s_arprot[port]  <= 3'($urandom);
      s_arqos[port]   <= 4'($urandom);
    end

    hic_tb_dram #(
        .PORT(port)
    ) u_dram (
        .clk(clk),
        .rst_n(rst_n),
        .awid(m_awid[port]),
        .awaddr(m_awaddr[port]),
        .awlen(m_awlen[port]),
        .awsize(m_awsize[port]),
        .awburst(m_awburst[port]),
        .awvalid(m_awvalid[port]),
        .awready(m_awready[port]),
        .wdata(m_wdata[port]),
        .wstrb(m_wstrb[port]),
        .wlast(m_wlast[port]),
        .wvalid(m_wvalid[port]),
        .wready(m_wready[port]),
        .bid(m_bid[port]),
        .bresp(m_bresp[port]),
        .bvalid(m_bvalid[port]),
        .bready(m_bready[port]),
        .arid(m_arid[port]),
        .araddr(m_araddr[port]),
        .arlen(m_arlen[port]),
        .arsize(m_arsize[port]),
        .arburst(m_arburst[port]),
        .arvalid(m_arvalid[port]),
        .arready(m_arready[port]),
        .rid(m_rid[port]),
        .rdata(m_rdata[port]),
        .rresp(m_rresp[port]),
        .rlast(m_rlast[port]),
        .rvalid(m_rvalid[port]),
        .rready(m_rready[port]),
        .r_line(dram_r_line[port]),
        .b_line(dram_b_line[port]),
        .b_data(dram_b_data[port]),
        .b_strb(dram_b_strb[port])
    );
  end

`ifdef HIC_VARIANT_F
  hic_tb_far u_far (
      .clk(clk),
      .rst_n(rst_n),
      .awid(far_awid),
      .awaddr(far_awaddr),
      .awlen(far_awlen),
      .awsize(far_awsize),
      .awvalid(far_awvalid),
      .awready(far_awready),
      .wdata(far_wdata),
      .wstrb(far_wstrb),
      .wlast(far_wlast),
      .wvalid(far_wvalid),
      .wready(far_wready),
      .bid(far_bid),
      .bresp(far_bresp),
      .bvalid(far_bvalid),
      .bready(far_bready),
      .arid(far_arid),
      .araddr(far_araddr),
      .arlen(far_arlen),
      .arsize(far_arsize),
      .arvalid(far_arvalid),
      .arready(far_arready),
      .rid(far_rid),
      .rdata(far_rdata),
      .rresp(far_rresp),
      .rlast(far_rlast),
      .rvalid(far_rvalid),
      .rready(far_rready)
  );
`endif

  hic_tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .pready(apb_pready),
      .prdata(apb_prdata),
      .pslverr(apb_pslverr)
  );

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  // Every handshake goes to the model in one fixed order per cycle:
  // downstream responses, then acceptances (port 0 before port 1, write
  // before read), then host responses.

  // reset release and first host request, for the error log cycle stamps
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_release_cycle = cycle + 1;
      accept_seen = 1'b0;
    end else if (!accept_seen && ((s_arvalid[0] && s_arready[0]) || (s_awvalid[0] && s_awready[0]) ||
                                  (s_arvalid[1] && s_arready[1]) || (s_awvalid[1] && s_awready[1]))) begin
      accept_seen = 1'b1;
      first_accept_cycle = cycle;
    end
  end

  function automatic bit is_tt_line(logic [33:0] line);
    return longint'(line) >= (longint'(TT_BASE) << 6) &&
        longint'(line) < (longint'(TT_BASE) << 6) + HOST_PAGES / 2;
  endfunction

  // Write bursts in AW order, for the write wait
  bit [7:0] aw_order_id[2][$];
  int aw_order_left[2][$];
  longint unsigned aw_order_cycle[2][$];
  longint unsigned wr_ready_q[2][256][$];
  longint unsigned rd_ar_q[2][256][$];

  // Cycles in which the host withholds RREADY or BREADY from a valid
  // response of its port, counted since reset and left out of the waits
  longint unsigned r_held[2];
  longint unsigned b_held[2];
  longint unsigned rd_held_q[2][256][$];
  longint unsigned wr_held_q[2][256][$];

  function automatic bit measured(longint unsigned start);
    return measure_cutoff == 0 || start <= measure_cutoff;
  endfunction

  always @(posedge clk) begin
    int errors;
    bit [39:0] page_seen[$];
    if (!rst_n) begin
      for (int port = 0; port < 2; port++) begin
        aw_order_id[port].delete();
        aw_order_left[port].delete();
        aw_order_cycle[port].delete();
        for (int id = 0; id < 256; id++) begin
          wr_ready_q[port][id].delete();
          rd_ar_q[port][id].delete();
          wr_held_q[port][id].delete();
          rd_held_q[port][id].delete();
        end
        r_held[port] = 0;
        b_held[port] = 0;
      end
    end
    if (rst_n) begin
      errors = 0;
      page_seen.delete();

      // downstream
      for (int mp = 0; mp < 2; mp++) begin
        if (m_arvalid[mp] && m_arready[mp]) begin
          last_progress = cycle;
          if (is_tt_line(m_araddr[mp][39:6])) begin
            meta_rd_inflight++;
            if (meta_rd_inflight > meta_rd_inflight_max) meta_rd_inflight_max = meta_rd_inflight;
          end
        end
        if (m_rvalid[mp] && m_rready[mp]) begin
          last_progress = cycle;
          if (is_tt_line(dram_r_line[mp])) meta_rd_inflight--;
          errors += ref_dram_rd(mp, int'(m_rid[mp]), longint'(dram_r_line[mp]), int'(m_rresp[mp]),
                                cycle);
        end
        if (m_bvalid[mp] && m_bready[mp]) begin
          last_progress = cycle;
          if (!m_bid[mp][7]) dram_demand_writes++;
          errors += ref_dram_wr(
              mp,
              int'(m_bid[mp]),
              longint'(dram_b_line[mp]),
              dram_b_data[mp],
              dram_b_strb[mp],
              int'(m_bresp[mp]),
              cycle
          );
        end
        if ((m_awvalid[mp] && m_awready[mp]) || (m_wvalid[mp] && m_wready[mp]))
          last_progress = cycle;
        if (mig_log_on && m_arvalid[mp] && m_arready[mp] && m_arid[mp][7:6] == 2'b11 &&
            m_araddr[mp][39:6] >= mig_log_lo && m_araddr[mp][39:6] <= mig_log_hi) begin
          mig_log_line.push_back(longint'(m_araddr[mp][39:6]));
          mig_log_cycle.push_back(cycle);
          mig_log_write.push_back(1'b0);
        end
        if (mig_log_on && m_bvalid[mp] && m_bready[mp] && m_bid[mp][7:6] == 2'b11 &&
            dram_b_line[mp] >= mig_log_lo && dram_b_line[mp] <= mig_log_hi) begin
          mig_log_line.push_back(longint'(dram_b_line[mp]));
          mig_log_cycle.push_back(cycle);
          mig_log_write.push_back(1'b1);
        end
        if (mig_log_on && m_awvalid[mp] && m_awready[mp] && !m_awid[mp][7] &&
            m_awaddr[mp][39:6] >= mig_log_lo && m_awaddr[mp][39:6] <= mig_log_hi) begin
          dem_log_line.push_back(longint'(m_awaddr[mp][39:6]));
          dem_log_cycle.push_back(cycle);
        end
        if (m_arvalid[mp] && m_arready[mp] && m_arid[mp][7:6] == 2'b11) begin
          mig_reads++;
          if (!watch_far && !watch_write && m_araddr[mp][39:6] >= watch_lo &&
              m_araddr[mp][39:6] <= watch_hi && !watch_hit) begin
            watch_hit   = 1'b1;
            watch_cycle = cycle;
          end
          if (watch_log_on && !watch_far && !watch_write && m_araddr[mp][39:6] >= watch_lo &&
              m_araddr[mp][39:6] <= watch_hi) begin
            watch_log_line.push_back(longint'(m_araddr[mp][39:6]));
            watch_log_cycle.push_back(cycle);
          end
        end
        if (m_awvalid[mp] && m_awready[mp] && m_awid[mp][7:6] == 2'b11) begin
          mig_writes++;
          if (!watch_far && watch_write && m_awaddr[mp][39:6] >= watch_lo &&
              m_awaddr[mp][39:6] <= watch_hi && !watch_hit) begin
            watch_hit   = 1'b1;
            watch_cycle = cycle;
          end
        end
        if (m_arvalid[mp] && m_arready[mp] && forbidden_lines.exists(longint'(m_araddr[mp][39:6])))
          tb_fail(
              $sformatf(
              "m%0d read of line %09x, which only crossing bursts address", mp, m_araddr[mp][39:6]
              ));
        if (m_awvalid[mp] && m_awready[mp] && forbidden_lines.exists(longint'(m_awaddr[mp][39:6])))
          tb_fail(
              $sformatf(
              "m%0d write of line %09x, which only crossing bursts address", mp, m_awaddr[mp][39:6]
              ));
      end

`ifdef HIC_VARIANT_F
      if (far_arvalid && far_arready) begin
        far_reads++;
        if (watch_far && !watch_write && far_araddr[39:6] >= watch_lo &&
            far_araddr[39:6] <= watch_hi && !watch_hit) begin
          watch_hit   = 1'b1;
          watch_cycle = cycle;
        end
      end
      if (far_bvalid && far_bready) far_write_responses++;
      if (far_bvalid && far_bready && far_aw_line_by_id.exists(int'(far_bid)))
        far_b_cycle_by_line[far_aw_line_by_id[int'(far_bid)]] = cycle;
      if (far_awvalid && far_awready) begin
        far_writes++;
        far_aw_line_by_id[int'(far_awid)] = longint'(far_awaddr[39:6]);
        if (watch_far && watch_write && far_awaddr[39:6] >= watch_lo &&
            far_awaddr[39:6] <= watch_hi && !watch_hit) begin
          watch_hit   = 1'b1;
          watch_cycle = cycle;
        end
      end
`endif

      // host acceptance
      for (int port = 0; port < 2; port++) begin
        // A W beat may be taken in the cycle of its AW, never before it.
        if (s_wvalid[port] && w_beats[port] >= aw_beats[port]) begin
          w_ahead_cycles[port]++;
          if (s_awvalid[port] && s_awready[port]) w_with_aw_cycles[port]++;
        end
        if (s_awvalid[port] && s_awready[port]) aw_beats[port] += longint'(s_awlen[port]) + 1;
        if (s_wvalid[port] && s_wready[port]) begin
          w_beats[port]++;
          if (w_beats[port] > aw_beats[port])
            tb_fail($sformatf("s%0d W beat %0d taken before its AW", port, w_beats[port]));
        end
        if (s_awvalid[port] && s_awready[port]) begin
          aw_order_id[port].push_back(s_awid[port]);
          aw_order_left[port].push_back(int'(s_awlen[port]) + 1);
          aw_order_cycle[port].push_back(cycle);
        end
        if (s_wvalid[port] && s_wready[port] && aw_order_left[port].size() > 0) begin
          aw_order_left[port][0]--;
          if (aw_order_left[port][0] == 0) begin
            wr_ready_q[port][aw_order_id[port][0]].push_back(cycle);
            wr_held_q[port][aw_order_id[port][0]].push_back(b_held[port]);
            void'(aw_order_id[port].pop_front());
            void'(aw_order_left[port].pop_front());
            void'(aw_order_cycle[port].pop_front());
          end
        end
        if (s_awvalid[port] && s_awready[port]) begin
          last_progress = cycle;
          wr_out[port]++;
          aw_done[port]++;
          presented--;
          errors += ref_aw(
              port,
              int'(s_awid[port]),
              longint'(s_awaddr[port]),
              int'(s_awlen[port]),
              int'(s_awsize[port]),
              int'(s_awburst[port]),
              cycle
          );
          page_seen.push_back({s_awaddr[port][39:6], 6'd0});
        end
        if (s_wvalid[port] && s_wready[port]) begin
          last_progress = cycle;
          errors += ref_w(port, s_wdata[port], s_wstrb[port], int'(s_wlast[port]), cycle);
        end
        if (s_arvalid[port] && s_arready[port]) begin
          last_progress = cycle;
          rd_out[port]++;
          ar_done[port]++;
          presented--;
          last_ar_cycle[port] = cycle;
          rvalid_seen[port] = 1'b0;
          ar_cycle_by_id[port][s_arid[port]] = cycle;
          ar_cycle_by_page[int'(s_araddr[port][39:12])] = cycle;
          rd_ar_q[port][s_arid[port]].push_back(cycle);
          rd_held_q[port][s_arid[port]].push_back(r_held[port]);
          errors += ref_ar(
              port,
              int'(s_arid[port]),
              longint'(s_araddr[port]),
              int'(s_arlen[port]),
              int'(s_arsize[port]),
              int'(s_arburst[port]),
              cycle
          );
          page_seen.push_back({s_araddr[port][39:6], 6'd0});
        end
      end
      if (page_seen.size() > 1) begin
        for (int i = 1; i < page_seen.size(); i++) begin
          if (page_seen[i] == page_seen[0]) same_cycle_ties++;
        end
      end

      // oldest measured request still pending
      if (pending_scan) begin
        oldest_pending_wait = 0;
        for (int port = 0; port < 2; port++) begin
          for (int id = 0; id < 256; id++) begin
            if (rd_ar_q[port][id].size() > 0 && measured(rd_ar_q[port][id][0]) &&
                cycle - rd_ar_q[port][id][0] > oldest_pending_wait)
              oldest_pending_wait = cycle - rd_ar_q[port][id][0];
            if (wr_ready_q[port][id].size() > 0 && measured(wr_ready_q[port][id][0]) &&
                cycle - wr_ready_q[port][id][0] > oldest_pending_wait)
              oldest_pending_wait = cycle - wr_ready_q[port][id][0];
          end
        end
        pending_scan = 1'b0;
      end

      // host responses
      for (int port = 0; port < 2; port++) begin
        if (s_rvalid[port] && !s_rready[port]) r_held[port]++;
        if (s_bvalid[port] && !s_bready[port]) b_held[port]++;
        if (s_rvalid[port] && !rvalid_seen[port]) begin
          rvalid_seen[port] = 1'b1;
          first_rvalid_cycle[port] = cycle;
        end
        if (s_rvalid[port] && s_rready[port]) begin
          last_progress = cycle;
          rd_lines_done++;
          r_count_by_id[port][s_rid[port]]++;
          if (s_rresp[port] == RESP_SLVERR) r_slverr_by_id[port][s_rid[port]]++;
          errors += ref_r(
              port,
              int'(s_rid[port]),
              s_rdata[port],
              int'(s_rresp[port]),
              int'(s_rlast[port]),
              cycle
          );
          if (s_rlast[port] && rd_ar_q[port][s_rid[port]].size() > 0) begin
            automatic longint unsigned waited = cycle - rd_ar_q[port][s_rid[port]][0];
            automatic longint unsigned held = r_held[port] - rd_held_q[port][s_rid[port]][0];
            if (wait_measure && measured(rd_ar_q[port][s_rid[port]][0])) begin
              if (waited > max_burst_read_wait) max_burst_read_wait = waited;
              if (waited - held > max_read_wait_net) max_read_wait_net = waited - held;
            end
            void'(rd_ar_q[port][s_rid[port]].pop_front());
            void'(rd_held_q[port][s_rid[port]].pop_front());
          end
          if (s_rlast[port]) begin
            rd_out[port]--;
            r_done_by_id[port][s_rid[port]] = cycle;
            if (cycle - ar_cycle_by_id[port][s_rid[port]] > max_read_wait)
              max_read_wait = cycle - ar_cycle_by_id[port][s_rid[port]];
          end
        end
        if (s_bvalid[port] && s_bready[port] && wr_ready_q[port][s_bid[port]].size() > 0) begin
          // a write waits from the later of its AW and last W to its B
          automatic longint unsigned waited = cycle - wr_ready_q[port][s_bid[port]][0];
          automatic longint unsigned held = b_held[port] - wr_held_q[port][s_bid[port]][0];
          if (wait_measure && measured(wr_ready_q[port][s_bid[port]][0])) begin
            if (waited > max_write_wait) max_write_wait = waited;
            if (waited - held > max_write_wait_net) max_write_wait_net = waited - held;
          end
          void'(wr_ready_q[port][s_bid[port]].pop_front());
          void'(wr_held_q[port][s_bid[port]].pop_front());
        end
        if (s_bvalid[port] && s_bready[port]) begin
          last_progress = cycle;
          b_done_by_id[port][s_bid[port]] = cycle;
          b_count_by_id[port][s_bid[port]]++;
          wr_out[port]--;
          wr_lines_done++;
          errors += ref_b(port, int'(s_bid[port]), int'(s_bresp[port]), cycle);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Protocol checks
  // --------------------------------------------------------------------------
  logic rst_n_q;
  logic [522:0] s_r_hold[2];
  logic [9:0] s_b_hold[2];
  logic [48:0] m_ar_hold[2];
  logic [48:0] m_aw_hold[2];
  logic [576:0] m_w_hold[2];
  logic s_r_stall[2];
  logic s_b_stall[2];
  logic m_ar_stall[2];
  logic m_aw_stall[2];
  logic m_w_stall[2];
  logic constant_reported[2] = '{1'b0, 1'b0};
  logic far_constant_reported = 1'b0;

  always @(irq) irq_pin = irq;

  // largest wait for a frame, timed by the hold checker
`ifndef HIC_GLS_LOCK
  always @(posedge clk) max_frame_wait = u_dut.u_core.u_lock.u_hold.u_hic_lock_hold_chk.max_frame_wait;
  always @(posedge clk) lock_held_count = $countones(u_dut.u_core.u_lock.u_hold.held_reg);
`endif

  // lock holds and hold place waits, seen by the migration checker
`ifndef HIC_GLS_MIG
  always @(posedge clk) begin
    for (int kind = 0; kind < 16; kind++)
      mig_hold_max[kind] = u_dut.u_core.u_mig.u_hic_mig_chk.max_hold[kind];
    mig_place_waits = u_dut.u_core.u_mig.u_hic_mig_chk.place_waits;
    mig_place_wait_max = u_dut.u_core.u_mig.u_hic_mig_chk.max_place_wait;
    mig_place_wait_age = u_dut.u_core.u_mig.u_hic_mig_chk.max_place_wait_hold;
  end
`endif

  // AxQOS of each downstream class (HIC-DN-05)
  function automatic logic [3:0] class_qos(logic [7:0] id);
    return !id[7] ? 4'd8 : (id[6] ? 4'd4 : 4'd12);
  endfunction

  always @(posedge clk) begin
    rst_n_q <= rst_n;

    // Outputs are checked from the second reset cycle on, because a
    // synchronous reset only takes hold at the first edge.
    if (!rst_n && !rst_n_q) begin
      for (int i = 0; i < 2; i++) begin
        if (s_awready[i] !== 1'b0 || s_wready[i] !== 1'b0 || s_arready[i] !== 1'b0 ||
            s_rvalid[i] !== 1'b0 || s_bvalid[i] !== 1'b0)
          tb_fail($sformatf("host port %0d ready or valid not low in reset", i));
        if (m_awvalid[i] !== 1'b0 || m_wvalid[i] !== 1'b0 || m_arvalid[i] !== 1'b0 ||
            m_rready[i] !== 1'b0 || m_bready[i] !== 1'b0)
          tb_fail($sformatf("master port %0d ready or valid not low in reset", i));
      end
      if (apb_pready === 1'bx) tb_fail("APB PREADY unknown in reset");
`ifdef HIC_VARIANT_F
      if (far_awvalid !== 1'b0 || far_wvalid !== 1'b0 || far_arvalid !== 1'b0 ||
          far_rready !== 1'b0 || far_bready !== 1'b0)
        tb_fail("far port ready or valid not low in reset");
`endif
    end

    if (rst_n) begin
      for (int i = 0; i < 2; i++) begin
        if (s_r_stall[i] && (!s_rvalid[i] ||
            s_r_hold[i] !== {s_rid[i], s_rdata[i], s_rresp[i], s_rlast[i]}))
          tb_fail($sformatf("s%0d R changed before RREADY", i));
        if (s_b_stall[i] && (!s_bvalid[i] || s_b_hold[i] !== {s_bid[i], s_bresp[i]}))
          tb_fail($sformatf("s%0d B changed before BREADY", i));
        if (m_ar_stall[i] && (!m_arvalid[i] || m_ar_hold[i] !== {m_arid[i], m_araddr[i], 1'b0}))
          tb_fail($sformatf("m%0d AR changed before ARREADY", i));
        if (m_aw_stall[i] && (!m_awvalid[i] || m_aw_hold[i] !== {m_awid[i], m_awaddr[i], 1'b0}))
          tb_fail($sformatf("m%0d AW changed before AWREADY", i));
        if (m_w_stall[i] && (!m_wvalid[i] || m_w_hold[i] !== {m_wdata[i], m_wstrb[i], m_wlast[i]}))
          tb_fail($sformatf("m%0d W changed before WREADY", i));
        if ((s_rvalid[i] && $isunknown(
                {s_rid[i], s_rresp[i], s_rlast[i]}
            )) || (s_bvalid[i] && $isunknown(
                {s_bid[i], s_bresp[i]}
            )) || (m_arvalid[i] && $isunknown(
                {m_arid[i], m_araddr[i]}
            )) || (m_awvalid[i] && $isunknown(
                {m_awid[i], m_awaddr[i]}
            )))
          tb_fail($sformatf("unknown control on port %0d", i));
        if (s_rvalid[i] && s_rresp[i] == RESP_OKAY && $isunknown(s_rdata[i]))
          tb_fail($sformatf("s%0d RDATA unknown on an OKAY beat", i));
        s_r_stall[i]  <= s_rvalid[i] && !s_rready[i];
        s_b_stall[i]  <= s_bvalid[i] && !s_bready[i];
        m_ar_stall[i] <= m_arvalid[i] && !m_arready[i];
        m_aw_stall[i] <= m_awvalid[i] && !m_awready[i];
        m_w_stall[i]  <= m_wvalid[i] && !m_wready[i];
        s_r_hold[i]   <= {s_rid[i], s_rdata[i], s_rresp[i], s_rlast[i]};
        s_b_hold[i]   <= {s_bid[i], s_bresp[i]};
        m_ar_hold[i]  <= {m_arid[i], m_araddr[i], 1'b0};
        m_aw_hold[i]  <= {m_awid[i], m_awaddr[i], 1'b0};
        m_w_hold[i]   <= {m_wdata[i], m_wstrb[i], m_wlast[i]};
      end
      if ($isunknown(irq)) tb_fail("irq unknown");
      for (int i = 0; i < 2; i++) begin
        if (check_constants && !constant_reported[i] && (m_awlen[i] !== 8'd0 || m_awsize[i] !== 3'd6 || m_awburst[i] !== 2'd1 ||
            m_awlock[i] !== 1'b0 || m_awcache[i] !== 4'b0011 || m_awprot[i] !== 3'd0 ||
            m_wlast[i] !== 1'b1 || m_arlen[i] !== 8'd0 ||
            m_arsize[i] !== 3'd6 || m_arburst[i] !== 2'd1 || m_arlock[i] !== 1'b0 ||
            m_arcache[i] !== 4'b0011 || m_arprot[i] !== 3'd0 ||
            (m_awvalid[i] && m_awqos[i] !== class_qos(m_awid[i])) ||
            (m_arvalid[i] && m_arqos[i] !== class_qos(m_arid[i])))) begin
          constant_reported[i] <= 1'b1;
          tb_fail($sformatf(
                  {
                    "m%0d constant outputs differ from their specified values: ",
                    "awlen %0d awsize %0d awburst %0d awlock %0d awcache %0d awprot %0d ",
                    "awqos %0d wlast %0d arlen %0d arsize %0d arburst %0d arlock %0d ",
                    "arcache %0d arprot %0d arqos %0d"
                  },
                  i,
                  m_awlen[i],
                  m_awsize[i],
                  m_awburst[i],
                  m_awlock[i],
                  m_awcache[i],
                  m_awprot[i],
                  m_awqos[i],
                  m_wlast[i],
                  m_arlen[i],
                  m_arsize[i],
                  m_arburst[i],
                  m_arlock[i],
                  m_arcache[i],
                  m_arprot[i],
                  m_arqos[i]
                  ));
        end
      end
`ifdef HIC_VARIANT_F
      if (check_constants && !far_constant_reported && (far_awlen !== 8'd1 || far_awsize !== 3'd5 ||
          far_arlen !== 8'd1 || far_arsize !== 3'd5 || far_awburst !== 2'd1 ||
          far_arburst !== 2'd1 || far_awcache !== 4'b0011 || far_arcache !== 4'b0011 ||
          far_awlock !== 1'b0 || far_arlock !== 1'b0 || far_awprot !== 3'd0 ||
          far_arprot !== 3'd0)) begin
        far_constant_reported <= 1'b1;
        tb_fail($sformatf(
                {
                  "far port constant outputs differ from their specified values: ",
                  "awlen %0d awsize %0d awburst %0d awlock %0d awcache %0d awprot %0d ",
                  "awqos %0d arlen %0d arsize %0d arburst %0d arlock %0d arcache %0d ",
                  "arprot %0d arqos %0d"
                },
                far_awlen,
                far_awsize,
                far_awburst,
                far_awlock,
                far_awcache,
                far_awprot,
                far_awqos,
                far_arlen,
                far_arsize,
                far_arburst,
                far_arlock,
                far_arcache,
                far_arprot,
                far_arqos
                ));
      end
`endif
    end else begin
      for (int i = 0; i < 2; i++) begin
        s_r_stall[i]  <= 1'b0;
        s_b_stall[i]  <= 1'b0;
        m_ar_stall[i] <= 1'b0;
        m_aw_stall[i] <= 1'b0;
        m_w_stall[i]  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Metadata SRAM error injection
  // --------------------------------------------------------------------------
  // The bank macros are reached by name, so this follows the default cache
  // geometry: 128 sets of 8 ways per bank, tag rows of three 128x64 macros
  // and data in four 256x256 macros of 256 entries each.
  localparam int McSetW = 7;
  localparam int McTagW = 19;
  localparam int McWays = 8;

`ifndef HIC_GLS_MCACHE
  genvar sram_bank;
  generate
    for (sram_bank = 0; sram_bank < 4; sram_bank++) begin : g_sram_flip
      always @(negedge clk) begin : flip
        logic [McSetW-1:0] set;
        logic [McTagW-1:0] tag;
        logic [     191:0] tag_row;
        logic [       9:0] entry;
        if (sram_flip_request && sram_flip_page[1:0] == sram_bank) begin
          set = sram_flip_page[2+:McSetW];
          tag = sram_flip_page[2+McSetW+:McTagW];
          tag_row = {
            u_dut.u_core.u_mcache.g_bank[sram_bank].u_bank.u_tag_ram.g_macro.g_row[0].g_column[2].g_128x64.u_macro.peek(
                set
            ),
            u_dut.u_core.u_mcache.g_bank[sram_bank].u_bank.u_tag_ram.g_macro.g_row[0].g_column[1].g_128x64.u_macro.peek(
                set
            ),
            u_dut.u_core.u_mcache.g_bank[sram_bank].u_bank.u_tag_ram.g_macro.g_row[0].g_column[0].g_128x64.u_macro.peek(
                set
            )
          };
          sram_flip_ways = 0;
          for (int way = 0; way < McWays; way++) begin
            if (tag_row[way*McTagW+:McTagW] == tag) begin
              entry = {set, 3'(way)};
              case (entry[9:8])
                2'd0:
                u_dut.u_core.u_mcache.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[0].g_column[0].g_256x256.u_macro.flip_bits(
                    entry[7:0], sram_flip_mask
                );
                2'd1:
                u_dut.u_core.u_mcache.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[1].g_column[0].g_256x256.u_macro.flip_bits(
                    entry[7:0], sram_flip_mask
                );
                2'd2:
                u_dut.u_core.u_mcache.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[2].g_column[0].g_256x256.u_macro.flip_bits(
                    entry[7:0], sram_flip_mask
                );
                default:
                u_dut.u_core.u_mcache.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[3].g_column[0].g_256x256.u_macro.flip_bits(
                    entry[7:0], sram_flip_mask
                );
              endcase
              sram_flip_ways++;
            end
          end
          sram_flip_request = 1'b0;
        end
      end
    end
  endgenerate
`endif

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && host_pending() > 0 && cycle - last_progress > WatchdogCycles) begin
      tb_fail($sformatf(
              "watchdog: no handshake for %0d cycles with %0d requests pending",
              WatchdogCycles,
              host_pending()
              ));
      end_test();
    end
    if (cycle > max_cycles) begin
      tb_fail($sformatf("test ran past %0d cycles", max_cycles));
      end_test();
    end
  end

  // --------------------------------------------------------------------------
  // Ports at the falling edge
  // --------------------------------------------------------------------------
  // Every valid and ready output that is not low, by name
  function automatic string busy_ports();
    string names;
    names = "";
    for (int i = 0; i < 2; i++) begin
      if (s_awready[i] !== 1'b0) names = {names, $sformatf(" s%0d_awready", i)};
      if (s_wready[i] !== 1'b0) names = {names, $sformatf(" s%0d_wready", i)};
      if (s_arready[i] !== 1'b0) names = {names, $sformatf(" s%0d_arready", i)};
      if (s_rvalid[i] !== 1'b0) names = {names, $sformatf(" s%0d_rvalid", i)};
      if (s_bvalid[i] !== 1'b0) names = {names, $sformatf(" s%0d_bvalid", i)};
      if (m_awvalid[i] !== 1'b0) names = {names, $sformatf(" m%0d_awvalid", i)};
      if (m_wvalid[i] !== 1'b0) names = {names, $sformatf(" m%0d_wvalid", i)};
      if (m_arvalid[i] !== 1'b0) names = {names, $sformatf(" m%0d_arvalid", i)};
      if (m_rready[i] !== 1'b0) names = {names, $sformatf(" m%0d_rready", i)};
      if (m_bready[i] !== 1'b0) names = {names, $sformatf(" m%0d_bready", i)};
    end
    if (apb_pready !== 1'b0) names = {names, " pready"};
    if (irq !== 1'b0) names = {names, " irq"};
`ifdef HIC_VARIANT_F
    if (far_awvalid !== 1'b0) names = {names, " far_awvalid"};
    if (far_wvalid !== 1'b0) names = {names, " far_wvalid"};
    if (far_arvalid !== 1'b0) names = {names, " far_arvalid"};
    if (far_rready !== 1'b0) names = {names, " far_rready"};
    if (far_bready !== 1'b0) names = {names, " far_bready"};
`endif
    return names;
  endfunction

  always @(negedge clk) begin
    fall_rst_n = rst_n;
    fall_busy = busy_ports();
    for (int i = 0; i < 2; i++) begin
      fall_arready[i] = s_arready[i] === 1'b1;
      fall_awready[i] = s_awready[i] === 1'b1;
      fall_arvalid[i] = s_arvalid[i] === 1'b1;
      fall_awvalid[i] = s_awvalid[i] === 1'b1;
    end
    ->fall;
  end

  // --------------------------------------------------------------------------
  // Test runner
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    rst_n <= tb_rst_n;
    ->tick;
  end

  initial begin
    hic_tb_env env;
`ifdef HIC_VARIANT_F
    variant_name = "hic_top_f";
`else
    variant_name = "hic_top_n";
`endif
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    env = new();
    env.run();
  end

endmodule
