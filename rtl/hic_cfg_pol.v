// ============================================================================
// hic_cfg_pol.v : shadow and active policy sets, epoch sequencer
// ============================================================================

`include "hic_defs.vh"

module hic_cfg_pol #(
    parameter integer EPOCH_CYCLES_RESET = 1000000
) (
    input wire clk,
    input wire rst_n,

    // register access
    input  wire                       write_commit,
    input  wire [`HIC_APB_ADDR_W-1:0] reg_addr,
    input  wire [`HIC_APB_DATA_W-1:0] write_data,
    input  wire [                3:0] write_strb,
    output reg  [`HIC_APB_DATA_W-1:0] read_data,
    output reg                        read_hit,

    // active set
    output wire [ 7:0] pol_promote_th,
    output wire [ 7:0] pol_demote_th,
    output wire [ 3:0] pol_sample_rate,
    output wire [15:0] pol_demote_budget,
    output wire [27:0] pol_frame_low_wm,
    output wire [27:0] pol_frame_high_wm,
    output wire [ 3:0] pol_en,
    output wire [31:0] epoch,
    output wire        epoch_tick,
    output wire        policy_copied
);

  localparam integer DataW = `HIC_APB_DATA_W;
  localparam integer Fields = 8;
  localparam integer EpochW = 32;
  localparam [EpochW-1:0] EpochMin = 32'd64;
  localparam [EpochW-1:0] ResetCycles = EPOCH_CYCLES_RESET[EpochW-1:0];
  localparam [EpochW-1:0] ResetLength = (ResetCycles < EpochMin) ? EpochMin : ResetCycles;

  // field order follows the offsets 0x040 to 0x05C
  localparam integer FieldPromoteTh = 0;
  localparam integer FieldDemoteTh = 1;
  localparam integer FieldSampleRate = 2;
  localparam integer FieldDemoteBudget = 3;
  localparam integer FieldFrameLowWm = 4;
  localparam integer FieldFrameHighWm = 5;
  localparam integer FieldEpochCycles = 6;
  localparam integer FieldPolicyEn = 7;

  localparam [Fields*DataW-1:0] FieldMask = {
    32'h0000_000F,
    32'hFFFF_FFFF,
    32'h0FFF_FFFF,
    32'h0FFF_FFFF,
    32'h0000_FFFF,
    32'h0000_000F,
    32'h0000_00FF,
    32'h0000_00FF
  };

  localparam [Fields*DataW-1:0] FieldReset = {
    32'h0000_0002, ResetCycles, 32'd256, 32'd64, 32'd64, 32'd6, 32'd0, 32'd0
  };

  localparam [`HIC_APB_ADDR_W-1:0] ShadowBase = `HIC_REG_PROMOTE_TH;
  localparam [`HIC_APB_ADDR_W-1:0] ActiveBase = `HIC_REG_ACTIVE_BASE;

  // ----------------------------------------------------------------------------
  // Decode
  // ----------------------------------------------------------------------------
  wire [`HIC_APB_ADDR_W-1:0] shadow_offset = reg_addr - ShadowBase;
  wire [`HIC_APB_ADDR_W-1:0] active_offset = reg_addr - ActiveBase;
  wire sel_shadow = (shadow_offset < 12'd32);
  wire sel_active = (active_offset < 12'd32);
  wire [2:0] shadow_index = shadow_offset[4:2];
  wire [2:0] active_index = active_offset[4:2];
  wire sel_commit = (reg_addr == `HIC_REG_POLICY_COMMIT);
  wire sel_epoch = (reg_addr == `HIC_REG_EPOCH);

  wire [DataW-1:0] strobe_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };

  // ----------------------------------------------------------------------------
  // Shadow and active sets
  // ----------------------------------------------------------------------------
  reg [DataW-1:0] shadow_reg[0:Fields-1];
  reg [DataW-1:0] active_reg[0:Fields-1];
  reg commit_pending_reg;
  reg [EpochW-1:0] countdown_reg;
  reg [EpochW-1:0] epoch_reg;
  reg tick_reg;
  reg copied_reg;

  wire tick_now = (countdown_reg == {EpochW{1'b0}});
  wire copy_now = tick_now && commit_pending_reg;

  genvar field;
  generate
    for (field = 0; field < Fields; field = field + 1) begin : g_field
      wire [DataW-1:0] mask = FieldMask[field*DataW+:DataW];
      wire write_here = write_commit && sel_shadow && (shadow_index == field);

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg[field] <= FieldReset[field*DataW+:DataW];
        end else if (write_here) begin
          shadow_reg[field] <= (shadow_reg[field] & ~strobe_mask) | (write_data & strobe_mask & mask);
        end
      end

      // The whole set is copied in the tick cycle, so no unit sees half of it.
      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg[field] <= FieldReset[field*DataW+:DataW];
        end else if (copy_now) begin
          active_reg[field] <= shadow_reg[field];
        end
      end
    end
  endgenerate

  // A commit written in the cycle of a tick waits for the next tick.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pending_reg <= 1'b0;
    end else if (write_commit && sel_commit && write_strb[0] && write_data[0]) begin
      commit_pending_reg <= 1'b1;
    end else if (tick_now) begin
      commit_pending_reg <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Epoch sequencer
  // ----------------------------------------------------------------------------
  wire [EpochW-1:0] length_next = copy_now ? shadow_reg[FieldEpochCycles] :
      active_reg[FieldEpochCycles];
  wire [EpochW-1:0] length_used = (length_next < EpochMin) ? EpochMin : length_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      countdown_reg <= ResetLength - 1'b1;
      epoch_reg     <= {EpochW{1'b0}};
      tick_reg      <= 1'b0;
      copied_reg    <= 1'b0;
    end else begin
      countdown_reg <= tick_now ? length_used - 1'b1 : countdown_reg - 1'b1;
      epoch_reg     <= tick_now ? epoch_reg + 1'b1 : epoch_reg;
      tick_reg      <= tick_now;
      copied_reg    <= copy_now;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign pol_promote_th    = active_reg[FieldPromoteTh][7:0];
  assign pol_demote_th     = active_reg[FieldDemoteTh][7:0];
  assign pol_sample_rate   = active_reg[FieldSampleRate][3:0];
  assign pol_demote_budget = active_reg[FieldDemoteBudget][15:0];
  assign pol_frame_low_wm  = active_reg[FieldFrameLowWm][27:0];
  assign pol_frame_high_wm = active_reg[FieldFrameHighWm][27:0];
  assign pol_en            = active_reg[FieldPolicyEn][3:0];
  assign epoch             = epoch_reg;
  assign epoch_tick        = tick_reg;
  assign policy_copied     = copied_reg;

  always @(*) begin
    read_data = {DataW{1'b0}};
    read_hit  = 1'b1;
    if (sel_shadow) begin
      read_data = shadow_reg[shadow_index];
    end else if (sel_active) begin
      read_data = active_reg[active_index];
    end else if (sel_commit) begin
      read_data = {{(DataW - 1) {1'b0}}, commit_pending_reg};
    end else if (sel_epoch) begin
      read_data = epoch_reg;
    end else begin
      read_hit = 1'b0;
    end
  end

endmodule
