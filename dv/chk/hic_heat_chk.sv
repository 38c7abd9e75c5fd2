// ============================================================================
// hic_heat_chk.sv : heat lanes, sweep reads and candidate queues
// ============================================================================

`include "hic_defs.vh"

module hic_heat_chk #(
    parameter integer FAR_EN      = 0,
    parameter integer HOLD_CYCLES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [            `HIC_MC_BANKS-1:0] hot_valid,
    input wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] hot_page,
    input wire [            `HIC_MC_BANKS-1:0] ho_valid,
    input wire [            `HIC_MC_BANKS-1:0] ho_ready,
    input wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] ho_page,
    input wire                                 sw_valid,
    input wire                                 sw_ready,
    input wire [              `HIC_LINE_W-1:0] sw_addr,
    input wire [              `HIC_DSRC_W-1:0] sw_src,
    input wire                                 swr_valid,
    input wire [              `HIC_DSRC_W-1:0] swr_src,
    input wire                                 hc_demote_valid,
    input wire                                 hc_demote_ready,
    input wire [              `HIC_PAGE_W-1:0] hc_demote_page,
    input wire                                 hc_promote_valid,
    input wire                                 hc_promote_ready,
    input wire [              `HIC_PAGE_W-1:0] hc_promote_page,
    input wire                                 cfg_enable,
    input wire [              `HIC_PAGE_W-1:0] cfg_tt_base,
    input wire [              `HIC_PAGE_W-1:0] cfg_host_pages
);

  localparam integer PageW = `HIC_PAGE_W;

  default clocking cb @(posedge clk);
  endclocking

  logic reset_held = 1'b0;
  always_ff @(posedge clk) reset_held <= !rst_n;

  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> ho_valid == '0 && !sw_valid && !hc_demote_valid &&
                   !hc_promote_valid);

  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Heat update lanes
  // ----------------------------------------------------------------------------
  for (genvar lane = 0; lane < `HIC_MC_BANKS; lane++) begin : g_lane
    wire [PageW-1:0] page = ho_page[lane*PageW+:PageW];
    int waited;

    // cycles the current update has waited, restarting after its hold time
    always_ff @(posedge clk) begin
      if (!rst_n || !ho_valid[lane] || ho_ready[lane] || waited == HOLD_CYCLES - 1) begin
        waited <= 0;
      end else begin
        waited <= waited + 1;
      end
    end

    lane_bank :
    assert property (ho_valid[lane] |-> page[1:0] == lane[1:0]);
    lane_page_in_range :
    assert property (ho_valid[lane] |-> page < cfg_host_pages);
    // an untaken update stays for its hold time and may then be withdrawn
    logic must_hold;
    logic [PageW-1:0] held_page;

    always_ff @(posedge clk) begin
      must_hold <= rst_n && ho_valid[lane] && !ho_ready[lane] && (waited < HOLD_CYCLES - 1);
      held_page <= page;
    end

    lane_held :
    assert property (must_hold |-> ho_valid[lane] && page == held_page);
  end

  // ----------------------------------------------------------------------------
  // Hot far pages
  // ----------------------------------------------------------------------------
  for (genvar lane = 0; lane < `HIC_MC_BANKS; lane++) begin : g_hot
    wire [PageW-1:0] page = hot_page[lane*PageW+:PageW];

    hot_lane_bank :
    assert property (hot_valid[lane] |-> page[1:0] == lane[1:0]);
    hot_page_in_range :
    assert property (hot_valid[lane] |-> page < cfg_host_pages);
  end

  hot_far_only :
  assert property (hot_valid != '0 |-> FAR_EN != 0);

  // ----------------------------------------------------------------------------
  // Sweep reads
  // ----------------------------------------------------------------------------
  wire [`HIC_LINE_W-1:0] table_first = {cfg_tt_base, 6'd0};
  wire [`HIC_LINE_W-1:0] table_lines = ({6'd0, cfg_host_pages} + 1'b1) >> 1;
  int outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(sw_valid && sw_ready) -
          int'(swr_valid && swr_src[5:3] == 3'b111);
    end
  end

  sweep_stable :
  assert property (sw_valid && !sw_ready && cfg_enable |=> !cfg_enable || (sw_valid && $stable(
      sw_addr
  ) && $stable(
      sw_src
  )));
  sweep_enabled :
  assert property (sw_valid |-> cfg_enable);
  sweep_source :
  assert property (sw_valid |-> sw_src >= 6'd56);
  sweep_in_table :
  assert property (sw_valid |-> sw_addr >= table_first && sw_addr - table_first < table_lines);
  sweep_outstanding :
  assert property (outstanding >= 0 && outstanding <= 8);

  // ----------------------------------------------------------------------------
  // Candidate queues
  // ----------------------------------------------------------------------------
  demote_enabled :
  assert property (hc_demote_valid |-> cfg_enable);
  promote_enabled :
  assert property (hc_promote_valid |-> cfg_enable && FAR_EN != 0);
  demote_in_range :
  assert property (hc_demote_valid |-> hc_demote_page < cfg_host_pages);
  promote_in_range :
  assert property (hc_promote_valid |-> hc_promote_page < cfg_host_pages);
  demote_stable :
  assert property (hc_demote_valid && !hc_demote_ready && cfg_enable |=> !cfg_enable ||
                   (hc_demote_valid && $stable(
      hc_demote_page
  )));
  promote_stable :
  assert property (hc_promote_valid && !hc_promote_ready && cfg_enable |=> !cfg_enable ||
                   (hc_promote_valid && $stable(
      hc_promote_page
  )));

endmodule

`ifndef HIC_GLS_HEAT
bind hic_heat hic_heat_chk #(
    .FAR_EN     (FAR_EN),
    .HOLD_CYCLES(HOLD_CYCLES)
) u_heat_chk (
    .clk             (clk),
    .rst_n           (rst_n),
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
    .swr_src         (swr_src),
    .hc_demote_valid (hc_demote_valid),
    .hc_demote_ready (hc_demote_ready),
    .hc_demote_page  (hc_demote_page),
    .hc_promote_valid(hc_promote_valid),
    .hc_promote_ready(hc_promote_ready),
    .hc_promote_page (hc_promote_page),
    .cfg_enable      (cfg_enable),
    .cfg_tt_base     (cfg_tt_base),
    .cfg_host_pages  (cfg_host_pages)
);
`endif
