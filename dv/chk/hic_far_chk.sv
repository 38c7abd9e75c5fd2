// ============================================================================
// hic_far_chk.sv : far bursts, handshakes and line exclusion
// ============================================================================

`include "hic_defs.vh"

module hic_far_chk #(
    parameter integer ENTRIES = 16
) (
    input wire clk,
    input wire rst_n,

    // unit ports
    input wire                   fh_valid,
    input wire                   fh_ready,
    input wire                   fq_valid,
    input wire                   fq_ready,
    input wire                   fw_req,
    input wire                   fw_port,
    input wire [            1:0] fw_busy,
    input wire                   fr_valid,
    input wire                   fr_ready,
    input wire [ `HIC_TAG_W-1:0] fr_tag,
    input wire [`HIC_DATA_W-1:0] fr_data,
    input wire [            1:0] fr_resp,
    input wire                   fb_valid,
    input wire [ `HIC_TAG_W-1:0] fb_tag,
    input wire [            1:0] fb_resp,
    input wire                   fqr_valid,
    input wire                   fqr_ready,
    input wire [`HIC_SLOT_W-1:0] fqr_slot,
    input wire [`HIC_DATA_W-1:0] fqr_data,
    input wire                   fqb_valid,
    input wire                   fqb_ready,
    input wire [`HIC_SLOT_W-1:0] fqb_slot,
    input wire                   err_valid,
    input wire [            2:0] err_drop,

    // far master port
    input wire [      `HIC_ID_W-1:0] m_far_awid,
    input wire [    `HIC_ADDR_W-1:0] m_far_awaddr,
    input wire [     `HIC_LEN_W-1:0] m_far_awlen,
    input wire [                2:0] m_far_awsize,
    input wire [                1:0] m_far_awburst,
    input wire                       m_far_awlock,
    input wire [                3:0] m_far_awcache,
    input wire [                2:0] m_far_awprot,
    input wire [                3:0] m_far_awqos,
    input wire                       m_far_awvalid,
    input wire                       m_far_awready,
    input wire [`HIC_FAR_DATA_W-1:0] m_far_wdata,
    input wire [`HIC_FAR_STRB_W-1:0] m_far_wstrb,
    input wire                       m_far_wlast,
    input wire                       m_far_wvalid,
    input wire                       m_far_wready,
    input wire [      `HIC_ID_W-1:0] m_far_bid,
    input wire                       m_far_bvalid,
    input wire                       m_far_bready,
    input wire [      `HIC_ID_W-1:0] m_far_arid,
    input wire [    `HIC_ADDR_W-1:0] m_far_araddr,
    input wire [     `HIC_LEN_W-1:0] m_far_arlen,
    input wire [                2:0] m_far_arsize,
    input wire [                1:0] m_far_arburst,
    input wire                       m_far_arlock,
    input wire [                3:0] m_far_arcache,
    input wire [                2:0] m_far_arprot,
    input wire [                3:0] m_far_arqos,
    input wire                       m_far_arvalid,
    input wire                       m_far_arready,
    input wire [      `HIC_ID_W-1:0] m_far_rid,
    input wire                       m_far_rvalid,
    input wire                       m_far_rready
);

  default clocking cb @(posedge clk);
  endclocking

  // ----------------------------------------------------------------------------
  // Reset and constant outputs
  // ----------------------------------------------------------------------------
  logic reset_held = 1'b0;
  always_ff @(posedge clk) reset_held <= !rst_n;

  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_far_awvalid && !m_far_wvalid && !m_far_arvalid &&
                   !m_far_bready && !m_far_rready);

  // Internal handshakes are not gated in reset and are low once the unit's
  // own registers have been reset.
  internal_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> !fh_ready && !fq_ready && !fr_valid &&
                   !fb_valid && !fqr_valid && !fqb_valid);

  constant_attributes :
  assert property (@(posedge clk) m_far_awlen == 8'd1 && m_far_arlen == 8'd1 &&
                   m_far_awsize == 3'd5 && m_far_arsize == 3'd5 &&
                   m_far_awburst == `HIC_BURST_INCR && m_far_arburst == `HIC_BURST_INCR &&
                   !m_far_awlock && !m_far_arlock && m_far_awcache == 4'b0011 &&
                   m_far_arcache == 4'b0011 && m_far_awprot == 3'd0 && m_far_arprot == 3'd0);

  default disable iff (!rst_n);

  // Reset history must be known before the first clock edge, so this
  // testbench flag starts from a declared value. A property that reads a
  // past value holds only once rst_n was high at the edge before, because
  // after a reset of one edge that value is from before the reset.
  /* verilator lint_off PROCASSINIT */
  logic running = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) running <= rst_n;

  // ----------------------------------------------------------------------------
  // Handshakes
  // ----------------------------------------------------------------------------
  ar_stable :
  assert property (m_far_arvalid && !m_far_arready |=> m_far_arvalid && $stable(
      m_far_arid
  ) && $stable(
      m_far_araddr
  ) && $stable(
      m_far_arqos
  ));
  aw_stable :
  assert property (m_far_awvalid && !m_far_awready |=> m_far_awvalid && $stable(
      m_far_awid
  ) && $stable(
      m_far_awaddr
  ) && $stable(
      m_far_awqos
  ));
  w_stable :
  assert property (m_far_wvalid && !m_far_wready |=> m_far_wvalid && $stable(
      m_far_wdata
  ) && $stable(
      m_far_wstrb
  ) && $stable(
      m_far_wlast
  ));
  fr_stable :
  assert property (fr_valid && !fr_ready |=> fr_valid && $stable(
      fr_tag
  ) && $stable(
      fr_data
  ) && $stable(
      fr_resp
  ));
  demand_b_taken :
  assert property (rst_n && m_far_bvalid && (m_far_bid[`HIC_ID_W-1] == `HIC_DID_DEMAND) |-> m_far_bready);
  // a migration response has its queue place kept from the grant of its write
  migration_b_taken :
  assert property (rst_n && m_far_bvalid && (m_far_bid[`HIC_ID_W-1-:2] == `HIC_DID_MIG) |->
                   m_far_bready);
  fb_after_b :
  assert property (running && fb_valid |-> $past(
      m_far_bvalid && m_far_bready && (m_far_bid[`HIC_ID_W-1] == `HIC_DID_DEMAND)
  ) && (fb_tag[`HIC_TAG_WRITE:`HIC_WSLOT_W] == 2'b10) && !fb_resp[0]);
  fqr_stable :
  assert property (fqr_valid && !fqr_ready |=> fqr_valid && $stable(fqr_slot) && $stable(fqr_data));
  fqb_stable :
  assert property (fqb_valid && !fqb_ready |=> fqb_valid && $stable(fqb_slot));

  one_grant :
  assert property (!(fh_ready && fq_ready));
  ready_with_valid :
  assert property ((!fh_ready || fh_valid) && (!fq_ready || fq_valid));
  fetch_lane_free :
  assert property (fw_req |-> !fw_busy[fw_port] && fh_ready);
  drop_with_record :
  assert property (err_drop != 3'd0 |-> err_valid);

  // line aligned, class QoS
  address_aligned :
  assert property ((!m_far_arvalid || m_far_araddr[5:0] == 6'd0) &&
                   (!m_far_awvalid || m_far_awaddr[5:0] == 6'd0));
  ar_qos_class :
  assert property (m_far_arvalid |-> m_far_arqos == ((m_far_arid[7:6] == 2'b11) ? 4'd4 : 4'd8));
  aw_qos_class :
  assert property (m_far_awvalid |-> m_far_awqos == ((m_far_awid[7:6] == 2'b11) ? 4'd4 : 4'd8));

  // ----------------------------------------------------------------------------
  // Two-beat write bursts
  // ----------------------------------------------------------------------------
  logic w_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_second <= 1'b0;
    end else if (m_far_wvalid && m_far_wready) begin
      w_second <= !w_second;
    end
  end

  wlast_second_beat :
  assert property (m_far_wvalid |-> m_far_wlast == w_second);

  // ----------------------------------------------------------------------------
  // Transactions in flight
  // ----------------------------------------------------------------------------
  // A transaction is in flight from its address handshake to its response
  // handshake: the second R beat of its ID, or its B.
  localparam integer Slots = 64;

  logic [    Slots-1:0] live;
  logic [    Slots-1:0] live_write;
  logic [`HIC_ID_W-1:0] live_id                                  [Slots];
  logic [         33:0] live_line                                [Slots];
  logic [    Slots-1:0] live_half;
  int                   live_count;
  logic                 ar_clash;
  logic                 aw_clash;
  logic                 ar_id_dup;
  logic                 aw_id_dup;
  logic                 same_cycle_clash;
  int                   free_first;
  int                   free_second;
  int                   aw_slot;

  wire                  ar_fire = m_far_arvalid && m_far_arready;
  wire                  aw_fire = m_far_awvalid && m_far_awready;
  wire                  r_fire = m_far_rvalid && m_far_rready;
  wire                  b_fire = m_far_bvalid && m_far_bready;

  always_comb begin
    ar_clash   = 1'b0;
    aw_clash   = 1'b0;
    ar_id_dup  = 1'b0;
    aw_id_dup  = 1'b0;
    live_count = 0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (live[slot]) begin
        live_count++;
        if (live_line[slot] == m_far_araddr[39:6] && live_write[slot]) ar_clash = 1'b1;
        if (live_line[slot] == m_far_awaddr[39:6]) aw_clash = 1'b1;
        if (!live_write[slot] && live_id[slot] == m_far_arid) ar_id_dup = 1'b1;
        if (live_write[slot] && live_id[slot] == m_far_awid) aw_id_dup = 1'b1;
      end
    end
    same_cycle_clash = ar_fire && aw_fire && (m_far_araddr[39:6] == m_far_awaddr[39:6]);
    free_first = 0;
    free_second = 0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!live[slot]) begin
        free_second = free_first;
        free_first  = slot;
      end
    end
    aw_slot = ar_fire ? free_second : free_first;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live      <= '0;
      live_half <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (live[slot] && !live_write[slot] && r_fire && live_id[slot] == m_far_rid) begin
          if (live_half[slot]) begin
            live[slot]      <= 1'b0;
            live_half[slot] <= 1'b0;
          end else begin
            live_half[slot] <= 1'b1;
          end
        end
        if (live[slot] && live_write[slot] && b_fire && live_id[slot] == m_far_bid) begin
          live[slot] <= 1'b0;
        end
      end
      if (ar_fire) begin
        live[free_first]       <= 1'b1;
        live_write[free_first] <= 1'b0;
        live_half[free_first]  <= 1'b0;
        live_id[free_first]    <= m_far_arid;
        live_line[free_first]  <= m_far_araddr[39:6];
      end
      if (aw_fire) begin
        live[aw_slot]       <= 1'b1;
        live_write[aw_slot] <= 1'b1;
        live_half[aw_slot]  <= 1'b0;
        live_id[aw_slot]    <= m_far_awid;
        live_line[aw_slot]  <= m_far_awaddr[39:6];
      end
    end
  end

  read_after_write_excluded :
  assert property (ar_fire |-> !ar_clash);
  write_excluded :
  assert property (aw_fire |-> !aw_clash && !same_cycle_clash);
  read_id_unique :
  assert property (ar_fire |-> !ar_id_dup);
  write_id_unique :
  assert property (aw_fire |-> !aw_id_dup);
  in_flight_bounded :
  assert property (live_count <= ENTRIES);

endmodule

`ifndef HIC_GLS_FAR
bind hic_far hic_far_chk #(
    .ENTRIES(ENTRIES)
) u_far_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fh_valid     (fh_valid),
    .fh_ready     (fh_ready),
    .fq_valid     (fq_valid),
    .fq_ready     (fq_ready),
    .fw_req       (fw_req),
    .fw_port      (fw_port),
    .fw_busy      (fw_busy),
    .fr_valid     (fr_valid),
    .fr_ready     (fr_ready),
    .fr_tag       (fr_tag),
    .fr_data      (fr_data),
    .fr_resp      (fr_resp),
    .fb_valid     (fb_valid),
    .fb_tag       (fb_tag),
    .fb_resp      (fb_resp),
    .fqr_valid    (fqr_valid),
    .fqr_ready    (fqr_ready),
    .fqr_slot     (fqr_slot),
    .fqr_data     (fqr_data),
    .fqb_valid    (fqb_valid),
    .fqb_ready    (fqb_ready),
    .fqb_slot     (fqb_slot),
    .err_valid    (err_valid),
    .err_drop     (err_drop),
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
    .m_far_rvalid (m_far_rvalid),
    .m_far_rready (m_far_rready)
);
`endif

// ----------------------------------------------------------------------------
// Forwarded-line merge
// ----------------------------------------------------------------------------
module hic_far_fr_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   mig_fr_valid,
    input wire                   mig_fr_ready,
    input wire                   far_fr_valid,
    input wire                   far_fr_ready,
    input wire                   fr_valid,
    input wire                   fr_ready,
    input wire [ `HIC_TAG_W-1:0] fr_tag,
    input wire [`HIC_DATA_W-1:0] fr_data,
    input wire [            1:0] fr_resp
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a refused line stays offered, unchanged
  merged_hold :
  assert property (fr_valid && !fr_ready |=> fr_valid && $stable({fr_tag, fr_data, fr_resp}));

  // every merged handshake takes exactly one source line
  one_source :
  assert property (!(mig_fr_ready && far_fr_ready));
  source_taken :
  assert property ((fr_valid && fr_ready) ==
      ((mig_fr_valid && mig_fr_ready) || (far_fr_valid && far_fr_ready)));

endmodule

bind hic_far_fr hic_far_fr_chk u_hic_far_fr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mig_fr_valid(mig_fr_valid),
    .mig_fr_ready(mig_fr_ready),
    .far_fr_valid(far_fr_valid),
    .far_fr_ready(far_fr_ready),
    .fr_valid    (fr_valid),
    .fr_ready    (fr_ready),
    .fr_tag      (fr_tag),
    .fr_data     (fr_data),
    .fr_resp     (fr_resp)
);
