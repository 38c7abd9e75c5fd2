// ============================================================================
// fakeregfile_32x46.v : simulation model of the ASAP7 fakeregfile_32x46 macro
// ============================================================================

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  reg [45:0] storage[0:31];

  always @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

  // a read of the address written in the same cycle returns unknown data
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? {46{1'bx}} : storage[raddr_in];
    end
  end

endmodule
