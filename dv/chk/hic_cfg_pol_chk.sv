// ============================================================================
// hic_cfg_pol_chk.sv : policy commit, active set and epoch checks
// ============================================================================

`include "hic_defs.vh"

module hic_cfg_pol_chk #(
    parameter integer EPOCH_CYCLES_RESET = 1000000
) (
    input wire clk,
    input wire rst_n,

    input wire                       write_commit,
    input wire [`HIC_APB_ADDR_W-1:0] reg_addr,
    input wire [`HIC_APB_DATA_W-1:0] write_data,
    input wire [                3:0] write_strb,
    input wire [`HIC_APB_DATA_W-1:0] read_data,

    input wire [127:0] shadow_high,
    input wire [127:0] shadow_low,
    input wire [127:0] active_high,
    input wire [127:0] active_low,
    input wire         commit_pending,
    input wire         tick_now,
    input wire [ 31:0] countdown,
    input wire         epoch_tick,
    input wire         policy_copied
);

  localparam int EpochMin = 64;
  localparam int EpochField = 6;
  localparam int ResetLength = (EPOCH_CYCLES_RESET < EpochMin) ? EpochMin : EPOCH_CYCLES_RESET;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset history must be known before the first clock edge, so these
  // testbench flags start from a declared value.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic running = 1'b0;
  longint unsigned since_reset = 0;
  longint unsigned since_tick = 0;
  logic ticked = 1'b0;
  /* verilator lint_on PROCASSINIT */

  wire [255:0] shadow_set = {shadow_high, shadow_low};
  wire [255:0] active_set = {active_high, active_low};
  wire commit_write = write_commit && (reg_addr == `HIC_REG_POLICY_COMMIT) && write_strb[0] &&
      write_data[0];
  wire copy = tick_now && commit_pending;
  wire [31:0] next_length = copy ? shadow_set[EpochField*32+:32] : active_set[EpochField*32+:32];
  wire [31:0] length_in_use = (next_length < EpochMin) ? EpochMin : next_length;

  always_ff @(posedge clk) begin
    reset_seen <= reset_seen || !rst_n;
    running    <= rst_n && reset_seen;
    if (!rst_n) begin
      since_reset <= 0;
      since_tick  <= 0;
      ticked      <= 1'b0;
    end else begin
      since_reset <= since_reset + 1;
      since_tick  <= epoch_tick ? 1 : since_tick + 1;
      if (epoch_tick) ticked <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Commit and copy
  // ----------------------------------------------------------------------------
  commit_sets_pending :
  assert property (commit_write |=> commit_pending);
  pending_held :
  assert property (commit_pending && !tick_now |=> commit_pending);
  pending_needs_commit :
  assert property (!commit_pending && !commit_write |=> !commit_pending);
  pending_clears_at_tick :
  assert property (running && tick_now && !commit_write |=> !commit_pending);
  commit_reads_pending :
  assert property (reg_addr == `HIC_REG_POLICY_COMMIT |-> read_data == 32'(commit_pending));

  // The active set changes only in the copy, and then as a whole.
  active_only_at_copy :
  assert property (running && !copy |=> $stable(active_set));
  whole_set_copied :
  assert property (copy |=> active_set == $past(shadow_set));
  copy_reported :
  assert property (copy |=> policy_copied && epoch_tick);
  report_only_copy :
  assert property (running && !copy |=> !policy_copied);

  // ----------------------------------------------------------------------------
  // Epoch sequencer
  // ----------------------------------------------------------------------------
  first_tick_at_reset_length :
  assert property (epoch_tick && !ticked |-> since_reset == longint'(ResetLength));
  tick_at_epoch_length :
  assert property (running && tick_now |=> countdown == $past(length_in_use) - 1);
  tick_spacing :
  assert property (epoch_tick && ticked |-> since_tick >= longint'(EpochMin));

endmodule

bind hic_cfg_pol hic_cfg_pol_chk #(
    .EPOCH_CYCLES_RESET(EPOCH_CYCLES_RESET)
) u_cfg_pol_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .write_commit  (write_commit),
    .reg_addr      (reg_addr),
    .write_data    (write_data),
    .write_strb    (write_strb),
    .read_data     (read_data),
    .shadow_high   ({shadow_reg[7], shadow_reg[6], shadow_reg[5], shadow_reg[4]}),
    .shadow_low    ({shadow_reg[3], shadow_reg[2], shadow_reg[1], shadow_reg[0]}),
    .active_high   ({active_reg[7], active_reg[6], active_reg[5], active_reg[4]}),
    .active_low    ({active_reg[3], active_reg[2], active_reg[1], active_reg[0]}),
    .commit_pending(commit_pending_reg),
    .tick_now      (tick_now),
    .countdown     (countdown_reg),
    .epoch_tick    (epoch_tick),
    .policy_copied (policy_copied)
);
