// ============================================================================
// hic_far_fr.v : two-way merge of forwarded read lines
// ============================================================================

`include "hic_defs.vh"

module hic_far_fr (
    input wire clk,
    input wire rst_n,

    // lines of hic_mig
    input  wire                   mig_fr_valid,
    output wire                   mig_fr_ready,
    input  wire [ `HIC_TAG_W-1:0] mig_fr_tag,
    input  wire [`HIC_DATA_W-1:0] mig_fr_data,
    input  wire [            1:0] mig_fr_resp,

    // lines of hic_far
    input  wire                   far_fr_valid,
    output wire                   far_fr_ready,
    input  wire [ `HIC_TAG_W-1:0] far_fr_tag,
    input  wire [`HIC_DATA_W-1:0] far_fr_data,
    input  wire [            1:0] far_fr_resp,

    // merged lane to hic_port
    output wire                   fr_valid,
    input  wire                   fr_ready,
    output wire [ `HIC_TAG_W-1:0] fr_tag,
    output wire [`HIC_DATA_W-1:0] fr_data,
    output wire [            1:0] fr_resp
);

  // alternate when both wait
  reg prefer_far_reg;
  reg held_reg;
  reg held_far_reg;

  // A refused line stays on the lane until it is taken, even when the other
  // source would win the next turn, because hic_port needs a stable offer.
  wire held_valid = held_far_reg ? far_fr_valid : mig_fr_valid;
  wire pick_far = (held_reg && held_valid) ? held_far_reg :
      (far_fr_valid && (!mig_fr_valid || prefer_far_reg));

  assign fr_valid     = mig_fr_valid || far_fr_valid;
  assign fr_tag       = pick_far ? far_fr_tag : mig_fr_tag;
  assign fr_data      = pick_far ? far_fr_data : mig_fr_data;
  assign fr_resp      = pick_far ? far_fr_resp : mig_fr_resp;
  assign far_fr_ready = fr_ready && pick_far;
  assign mig_fr_ready = fr_ready && !pick_far;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_far_reg <= 1'b0;
    end else if (fr_valid && fr_ready) begin
      prefer_far_reg <= !pick_far;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg     <= 1'b0;
      held_far_reg <= 1'b0;
    end else begin
      held_reg     <= fr_valid && !fr_ready;
      held_far_reg <= pick_far;
    end
  end

endmodule
