// ============================================================================
// hic_far_wd.v : write buffer fetch lanes shared with hic_arb
// ============================================================================

`include "hic_defs.vh"

module hic_far_wd (
    // fetches of hic_arb, never stalled
    input wire [               1:0] arb_wd_req,
    input wire [2*`HIC_WSLOT_W-1:0] arb_wd_slot,

    // fetches of hic_far, only on a lane that hic_arb leaves free
    input  wire                    far_wd_req,
    input  wire                    far_wd_port,
    input  wire [`HIC_WSLOT_W-1:0] far_wd_slot,
    output wire [             1:0] far_wd_busy,

    // fetch lanes of hic_port
    output wire [               1:0] wd_req,
    output wire [2*`HIC_WSLOT_W-1:0] wd_slot
);

  localparam integer SlotW = `HIC_WSLOT_W;

  // hic_arb has no way to wait for its data, so it always wins its lane
  assign far_wd_busy = arb_wd_req;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire far_here = far_wd_req && (far_wd_port == lane[0]);
      assign wd_req[lane] = arb_wd_req[lane] || far_here;
      assign wd_slot[lane*SlotW+:SlotW] = arb_wd_req[lane] ? arb_wd_slot[lane*SlotW+:SlotW] :
          far_wd_slot;
    end
  endgenerate

endmodule
