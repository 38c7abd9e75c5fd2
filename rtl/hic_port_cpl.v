// ============================================================================
// hic_port_cpl.v : line completions counted into their bursts
// ============================================================================

`include "hic_defs.vh"

module hic_port_cpl #(
    parameter integer LANES   = 5,
    parameter integer SLOTS   = 64,
    parameter integer COUNT_W = 7,
    parameter integer FLAG_W  = 1,
    parameter integer DATA_W  = 1,
    parameter integer LOOKUPS = 1
) (
    input wire clk,
    input wire rst_n,

    // slot to burst binding, written when a line takes its slot
    input wire                     bind_valid,
    input wire [$clog2(SLOTS)-1:0] bind_slot,
    input wire [$clog2(SLOTS)-1:0] bind_txn,

    // burst opened with its line count
    input wire                     open_valid,
    input wire [$clog2(SLOTS)-1:0] open_txn,
    input wire [      COUNT_W-1:0] open_lines,

    // bursts that wait for line completions
    input wire [SLOTS-1:0] txn_live,

    // completion lanes
    input wire [              LANES-1:0] lane_hit,
    input wire [LANES*$clog2(SLOTS)-1:0] lane_slots,
    input wire [       LANES*FLAG_W-1:0] lane_flag,
    input wire [       LANES*DATA_W-1:0] lane_data,

    // slot to burst lookups
    input  wire [LOOKUPS*$clog2(SLOTS)-1:0] lookup_slot,
    output wire [LOOKUPS*$clog2(SLOTS)-1:0] lookup_txn,

    // results of this cycle
    output wire [LANES*$clog2(SLOTS)-1:0] lane_txns,
    output reg  [              SLOTS-1:0] slot_done,
    output wire [       SLOTS*DATA_W-1:0] slot_data,
    output wire [       SLOTS*FLAG_W-1:0] txn_flag,
    output wire [              SLOTS-1:0] txn_finish,
    output wire [              SLOTS-1:0] txn_empty,

    // bursts whose last line completed in the previous cycle
    output wire [SLOTS-1:0] release_txn
);

  localparam integer SlotW = $clog2(SLOTS);
  localparam integer HitW = $clog2(LANES + 1);

  // ----------------------------------------------------------------------------
  // Tables
  // ----------------------------------------------------------------------------
  reg [  SlotW-1:0] slot_txn_reg[0:SLOTS-1];
  reg [COUNT_W-1:0] txn_left_reg[0:SLOTS-1];
  reg [  SLOTS-1:0] release_reg;

  always @(posedge clk) begin
    if (bind_valid) begin
      slot_txn_reg[bind_slot] <= bind_txn;
    end
  end

  reg [SlotW-1:0] lane_slot[0:LANES-1];
  reg [SlotW-1:0] lane_txn [0:LANES-1];

  always @* begin : lane_unpack
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_slot[lane] = lane_slots[lane*SlotW+:SlotW];
      lane_txn[lane]  = slot_txn_reg[lane_slot[lane]];
    end
  end

  genvar output_lane;
  genvar lookup;
  generate
    for (output_lane = 0; output_lane < LANES; output_lane = output_lane + 1) begin : g_lane_txn
      assign lane_txns[output_lane*SlotW+:SlotW] = lane_txn[output_lane];
    end
    for (lookup = 0; lookup < LOOKUPS; lookup = lookup + 1) begin : g_lookup
      assign lookup_txn[lookup*SlotW+:SlotW] = slot_txn_reg[lookup_slot[lookup*SlotW+:SlotW]];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Slot decode
  // ----------------------------------------------------------------------------
  // Every slot completes once, so at most one lane names a slot in a cycle
  // and the lane data is merged by OR.
  reg [DATA_W-1:0] slot_merge[0:SLOTS-1];

  always @* begin : slot_decode
    integer entry;
    integer lane;
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin
      slot_done[entry]  = 1'b0;
      slot_merge[entry] = {DATA_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane_hit[lane] && (lane_slot[lane] == entry[SlotW-1:0])) begin
          slot_done[entry]  = 1'b1;
          slot_merge[entry] = slot_merge[entry] | lane_data[lane*DATA_W+:DATA_W];
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Burst decode
  // ----------------------------------------------------------------------------
  // Each lane is decoded to one bit per burst, and a burst adds its bits, so
  // no lane waits for the sum of another.
  reg [   HitW-1:0] txn_hits [0:SLOTS-1];
  reg [ FLAG_W-1:0] txn_merge[0:SLOTS-1];
  reg [COUNT_W-1:0] txn_next [0:SLOTS-1];

  always @* begin : txn_decode
    integer entry;
    integer lane;
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin
      txn_hits[entry]  = {HitW{1'b0}};
      txn_merge[entry] = {FLAG_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane_hit[lane] && (lane_txn[lane] == entry[SlotW-1:0])) begin
          txn_hits[entry]  = txn_hits[entry] + 1'b1;
          txn_merge[entry] = txn_merge[entry] | lane_flag[lane*FLAG_W+:FLAG_W];
        end
      end
      txn_next[entry] = txn_left_reg[entry] - {{(COUNT_W - HitW) {1'b0}}, txn_hits[entry]};
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      assign slot_data[slot*DATA_W+:DATA_W] = slot_merge[slot];
    end
  endgenerate

  genvar txn;
  generate
    for (txn = 0; txn < SLOTS; txn = txn + 1) begin : g_txn
      wire hit_any = (txn_hits[txn] != {HitW{1'b0}});

      assign txn_flag[txn*FLAG_W+:FLAG_W] = txn_merge[txn];
      assign txn_finish[txn] = txn_live[txn] && hit_any && (txn_next[txn] == {COUNT_W{1'b0}});
      assign txn_empty[txn] = (txn_left_reg[txn] == {COUNT_W{1'b0}});
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Line counts and release
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin : count_update
    integer entry;
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin
      txn_left_reg[entry] <= txn_next[entry];
    end
    if (open_valid) begin
      txn_left_reg[open_txn] <= open_lines;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg <= {SLOTS{1'b0}};
    end else begin
      release_reg <= txn_finish;
    end
  end

  assign release_txn = release_reg;

endmodule
