// ============================================================================
// hic_heat.v : access sampling, table sweep and candidate queues
// ============================================================================

`include "hic_defs.vh"

module hic_heat #(
    parameter integer FAR_EN      = 0,
    parameter integer SWEEP_GAP   = 16,
    parameter integer HOLD_CYCLES = 4,
    parameter integer QUEUE_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // demand samples from hic_lock
    input wire [            `HIC_MC_BANKS-1:0] hs_valid,
    input wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] hs_page,

    // far pages made hot by a heat update, from hic_lock
    input wire [            `HIC_MC_BANKS-1:0] hot_valid,
    input wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] hot_page,

    // heat updates to hic_mcache
    output wire [            `HIC_MC_BANKS-1:0] ho_valid,
    input  wire [            `HIC_MC_BANKS-1:0] ho_ready,
    output wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] ho_page,

    // sweep reads through hic_meta_mux, sources 56 to 63
    output wire                   sw_valid,
    input  wire                   sw_ready,
    output wire [`HIC_LINE_W-1:0] sw_addr,
    output wire [`HIC_DSRC_W-1:0] sw_src,
    input  wire                   swr_valid,
    input  wire [`HIC_DSRC_W-1:0] swr_src,
    input  wire [`HIC_DATA_W-1:0] swr_data,
    input  wire [            1:0] swr_resp,

    // candidate queues
    output wire                   hc_demote_valid,
    input  wire                   hc_demote_ready,
    output wire [`HIC_PAGE_W-1:0] hc_demote_page,
    output wire                   hc_promote_valid,
    input  wire                   hc_promote_ready,
    output wire [`HIC_PAGE_W-1:0] hc_promote_page,

    // policy, epochs and geometry
    input wire [            7:0] pol_promote_th,
    input wire [            7:0] pol_demote_th,
    input wire [            3:0] pol_sample_rate,
    input wire [            3:0] pol_en,
    input wire [           31:0] epoch,
    input wire                   epoch_tick,
    input wire                   cfg_enable,
    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,
    input wire [`HIC_PAGE_W-1:0] cfg_host_pages
);

  localparam integer Lanes = `HIC_MC_BANKS;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer PairW = PageW - 1;
  localparam integer Sources = 8;
  localparam integer SourceW = 3;
  localparam integer LfsrW = 32;
  localparam integer RandW = 15;
  localparam integer AgeW = $clog2(HOLD_CYCLES + 2);
  localparam integer GapW = $clog2(SWEEP_GAP + 1);

  // policy enables
  localparam integer EnDemote = 0;
  localparam integer EnFarDemote = 2;
  localparam integer EnFarPromote = 3;

  // x^32 + x^22 + x^2 + x + 1, one seed per lane
  localparam [LfsrW-1:0] LfsrTaps = 32'h8020_0003;
  localparam [LfsrW*4-1:0] LfsrSeeds = 128'h1357_9BDF_2468_ACE1_0F1E_2D3C_4B5A_6978;

  // ----------------------------------------------------------------------------
  // Sampling and heat updates
  // ----------------------------------------------------------------------------
  wire [RandW-1:0] sample_mask = ~({RandW{1'b1}} << pol_sample_rate);

  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
      reg [LfsrW-1:0] lfsr_reg;
      reg [LfsrW-1:0] lfsr_next;
      reg             hold_valid_reg;
      reg [PageW-1:0] hold_page_reg;
      reg [ AgeW-1:0] hold_age_reg;

      // Sixteen shifts a cycle, so the bits tested in neighbouring cycles
      // share no history.
      always @(*) begin : p_lfsr
        integer step;
        lfsr_next = lfsr_reg;
        for (step = 0; step < 16; step = step + 1) begin
          lfsr_next = lfsr_next[0] ? ((lfsr_next >> 1) ^ LfsrTaps) : (lfsr_next >> 1);
        end
      end

      wire sample = cfg_enable && hs_valid[lane] && ((lfsr_reg[RandW-1:0] & sample_mask) == 0);
      wire taken = hold_valid_reg && ho_ready[lane];
      // HOLD_CYCLES of 0 keeps an update until the bank takes it
      wire expired = (HOLD_CYCLES != 0) && hold_valid_reg && !ho_ready[lane] &&
          (hold_age_reg == HOLD_CYCLES[AgeW-1:0] - 1'b1);
      wire load = sample && (!hold_valid_reg || taken || expired);

      always @(posedge clk) begin
        if (!rst_n) begin
          lfsr_reg       <= LfsrSeeds[lane*LfsrW+:LfsrW];
          hold_valid_reg <= 1'b0;
          hold_age_reg   <= {AgeW{1'b0}};
        end else begin
          lfsr_reg <= lfsr_next;
          if (load) begin
            hold_valid_reg <= 1'b1;
            hold_age_reg   <= {AgeW{1'b0}};
          end else if (taken || expired) begin
            hold_valid_reg <= 1'b0;
          end else if (hold_valid_reg) begin
            hold_age_reg <= hold_age_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (load) begin
          hold_page_reg <= hs_page[lane*PageW+:PageW];
        end
      end

      assign ho_valid[lane] = hold_valid_reg;
      assign ho_page[lane*PageW+:PageW] = hold_page_reg;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Sweep issue
  // ----------------------------------------------------------------------------
  reg [PairW-1:0] pair_reg;
  reg [LineW-1:0] sw_addr_reg;

  // The first read waits one cycle after the sweep starts, so that the address
  // register holds the table base.
  reg armed_reg;
  reg [GapW-1:0] gap_reg;
  reg [Sources-1:0] source_busy_reg;
  reg [Sources*PairW-1:0] source_pair_reg;

  // Sources are used in turn, so the offered source holds while the read
  // waits for sw_ready.
  reg [SourceW-1:0] source_next_reg;
  wire source_found = !source_busy_reg[source_next_reg];
  wire [SourceW-1:0] source_free = source_next_reg;

  wire [PageW-1:0] pair_count = {1'b0, cfg_host_pages[PageW-1:1]} +
      {{(PageW - 1) {1'b0}}, cfg_host_pages[0]};
  wire last_pair = ({1'b0, pair_reg} + 1'b1) >= pair_count;
  // The sweep runs only while some enable can use its candidates, because it
  // would otherwise add table reads that no policy asked for.
  wire sweep_wanted = pol_en[EnDemote] || ((FAR_EN != 0) && pol_en[EnFarPromote]);
  wire sweep_on = cfg_enable && sweep_wanted && (cfg_host_pages != {PageW{1'b0}});
  wire [LineW-1:0] table_line = {cfg_tt_base, {`HIC_LINE_IN_PAGE_W{1'b0}}};

  wire demote_room;

  assign sw_valid = armed_reg && sweep_on && source_found && (gap_reg == {GapW{1'b0}}) &&
      demote_room;
  assign sw_addr = sw_addr_reg;
  assign sw_src = `HIC_MSRC_HEAT_LO | {{(`HIC_DSRC_W - SourceW) {1'b0}}, source_free};

  wire sw_fire = sw_valid && sw_ready;

  localparam [`HIC_DSRC_W-1:0] HeatSources = `HIC_MSRC_HEAT_LO;
  wire               ret_fire = swr_valid &&
      (swr_src[`HIC_DSRC_W-1:SourceW] == HeatSources[`HIC_DSRC_W-1:SourceW]);
  wire [SourceW-1:0] ret_source = swr_src[SourceW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_reg        <= {PairW{1'b0}};
      sw_addr_reg     <= {LineW{1'b0}};
      armed_reg       <= 1'b0;
      gap_reg         <= {GapW{1'b0}};
      source_busy_reg <= {Sources{1'b0}};
      source_next_reg <= {SourceW{1'b0}};
    end else begin
      armed_reg <= sweep_on;
      if (!armed_reg || !sweep_on) begin
        pair_reg    <= {PairW{1'b0}};
        sw_addr_reg <= table_line;
      end else if (sw_fire) begin
        pair_reg    <= last_pair ? {PairW{1'b0}} : pair_reg + 1'b1;
        sw_addr_reg <= last_pair ? table_line : sw_addr_reg + 1'b1;
      end
      if (sw_fire) begin
        gap_reg <= SWEEP_GAP[GapW-1:0] - 1'b1;
      end else if (gap_reg != {GapW{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end
      if (ret_fire) begin
        source_busy_reg[ret_source] <= 1'b0;
      end
      if (sw_fire) begin
        source_busy_reg[source_free] <= 1'b1;
        source_next_reg              <= source_next_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sw_fire) begin
      source_pair_reg[source_free*PairW+:PairW] <= pair_reg;
    end
  end

  // ----------------------------------------------------------------------------
  // Sweep returns
  // ----------------------------------------------------------------------------
  reg                   rs_valid_reg;
  reg [      PairW-1:0] rs_pair_reg;
  reg [`HIC_DATA_W-1:0] rs_data_reg;

  // The sweep waits while the demote queue could not take a record for every
  // read in flight, so demotion held back by its budget resumes where it
  // stopped instead of at the next pass.
  localparam integer LevelW = $clog2(QUEUE_DEPTH + 1);
  wire [LevelW-1:0] demote_level;
  wire [LevelW-1:0] promote_level;
  reg  [ SourceW:0] sweep_inflight;
  always @(*) begin : b_sweep_inflight
    integer source;
    sweep_inflight = {{SourceW{1'b0}}, rs_valid_reg};
    for (source = 0; source < Sources; source = source + 1) begin
      sweep_inflight = sweep_inflight + {{SourceW{1'b0}}, source_busy_reg[source]};
    end
  end
  assign demote_room = !pol_en[EnDemote] ||
      (({1'b0, demote_level} + {{(LevelW - SourceW) {1'b0}}, sweep_inflight}) <
       QUEUE_DEPTH[LevelW:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_valid_reg <= 1'b0;
    end else begin
      rs_valid_reg <= ret_fire && !swr_resp[1];
    end
  end

  always @(posedge clk) begin
    if (ret_fire) begin
      rs_pair_reg <= source_pair_reg[ret_source*PairW+:PairW];
      rs_data_reg <= swr_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Candidate decision, two entries per table line
  // ----------------------------------------------------------------------------
  wire [1:0] demote_pick;
  wire [1:0] promote_pick;
  wire       far_en = (FAR_EN != 0);

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire [`HIC_PAYLOAD_W-1:0] payload;
      wire [`HIC_PAYLOAD_W-1:0] unused_raw_payload;
      wire                      unused_any_error;
      wire                      unused_single_error;
      wire                      double_error;

      hic_entry_dec u_dec (
          .entry       (rs_data_reg[half*`HIC_ENTRY_W+:`HIC_ENTRY_W]),
          .payload     (payload),
          .raw_payload (unused_raw_payload),
          .any_error   (unused_any_error),
          .single_error(unused_single_error),
          .double_error(double_error)
      );

      wire [`HIC_STATE_W-1:0] state = payload[`HIC_E_STATE];
      wire [7:0] heat = payload[`HIC_E_HEAT];
      wire [7:0] decayed;

      hic_heat_decay u_decay (
          .heat   (heat),
          .stamp  (payload[`HIC_E_STAMP]),
          .epoch  (epoch[7:0]),
          .decayed(decayed)
      );
      wire [PageW-1:0] page = {rs_pair_reg, half[0]};
      wire usable = rs_valid_reg && !double_error && (page < cfg_host_pages);
      wire incomp_ok = !payload[`HIC_E_INCOMP] || (far_en && pol_en[EnFarDemote]);

      assign demote_pick[half] = usable && pol_en[EnDemote] && (state == `HIC_ST_NEAR) &&
          incomp_ok && (decayed <= pol_demote_th);
      wire unused_fields = ^{payload[`HIC_PAYLOAD_W-1:`HIC_E_SLOT_LSB], payload[`HIC_E_LENGTH]};

      assign promote_pick[half] = usable && far_en && pol_en[EnFarPromote] &&
          (state == `HIC_ST_FAR) && (decayed >= pol_promote_th);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Hot far pages
  // ----------------------------------------------------------------------------
  // Each lane keeps its latest hot page until the promote queue takes it. A
  // sweep line goes first, and a newer page of the lane replaces a waiting one,
  // because the next heat update of a page that is still hot offers it again.
  wire                   hot_on = far_en && cfg_enable && pol_en[EnFarPromote];
  reg  [      Lanes-1:0] hot_wait_reg;
  reg  [Lanes*PageW-1:0] hot_page_reg;
  wire [      Lanes-1:0] hot_grant;
  reg  [      PageW-1:0] hot_pick_page;
  wire                   sweep_promote = |promote_pick;
  wire                   promote_full = (promote_level == QUEUE_DEPTH[LevelW-1:0]);
  wire                   hot_push = hot_on && (|hot_wait_reg) && !sweep_promote && !promote_full;

  hic_rr_arb #(
      .N(Lanes)
  ) u_hot_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (hot_wait_reg),
      .advance(hot_push),
      .grant  (hot_grant)
  );

  always @(*) begin : b_hot_pick
    integer index;
    hot_pick_page = {PageW{1'b0}};
    for (index = 0; index < Lanes; index = index + 1) begin
      hot_pick_page = hot_pick_page |
          (hot_page_reg[index*PageW+:PageW] & {PageW{hot_grant[index]}});
    end
  end

  always @(posedge clk) begin : b_hot_wait
    integer index;
    if (!rst_n) begin
      hot_wait_reg <= {Lanes{1'b0}};
    end else begin
      for (index = 0; index < Lanes; index = index + 1) begin
        if (!hot_on) begin
          hot_wait_reg[index] <= 1'b0;
        end else if (hot_valid[index]) begin
          hot_wait_reg[index] <= 1'b1;
        end else if (hot_push && hot_grant[index]) begin
          hot_wait_reg[index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : b_hot_page
    integer index;
    for (index = 0; index < Lanes; index = index + 1) begin
      if (hot_valid[index]) begin
        hot_page_reg[index*PageW+:PageW] <= hot_page[index*PageW+:PageW];
      end
    end
  end

  wire [1:0] promote_push_pick = sweep_promote ? promote_pick : (hot_pick_page[0] ? 2'b10 : 2'b01);
  wire [PairW-1:0] promote_push_pair = sweep_promote ? rs_pair_reg : hot_pick_page[PageW-1:1];

  // ----------------------------------------------------------------------------
  // Candidate queues
  // ----------------------------------------------------------------------------
  // A queue record holds both pages of a table line, and a full queue drops
  // the line, because candidates are hints and the sweep comes round again.
  wire demote_dropped;
  wire promote_dropped;

  hic_heat_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_demote_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!cfg_enable),
      .push     (|demote_pick),
      .push_pick(demote_pick),
      .push_pair(rs_pair_reg),
      .out_valid(hc_demote_valid),
      .out_ready(hc_demote_ready),
      .out_page (hc_demote_page),
      .dropped  (demote_dropped),
      .level    (demote_level)
  );

  generate
    if (FAR_EN != 0) begin : g_promote
      hic_heat_queue #(
          .DEPTH(QUEUE_DEPTH)
      ) u_promote_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (!cfg_enable),
          .push     (sweep_promote || hot_push),
          .push_pick(promote_push_pick),
          .push_pair(promote_push_pair),
          .out_valid(hc_promote_valid),
          .out_ready(hc_promote_ready),
          .out_page (hc_promote_page),
          .dropped  (promote_dropped),
          .level    (promote_level)
      );
    end else begin : g_no_promote
      assign hc_promote_valid = 1'b0;
      assign hc_promote_page  = {PageW{1'b0}};
      assign promote_dropped  = 1'b0;
      assign promote_level    = {LevelW{1'b0}};
      wire unused_push = ^{promote_push_pick, promote_push_pair};
    end
  endgenerate

  wire unused_inputs = ^{epoch[31:8], epoch_tick, swr_resp[0], demote_dropped, promote_dropped,
      hc_promote_ready};

endmodule
