// ============================================================================
// fakeregfile_64x64.v : simulation model of the ASAP7 fakeregfile_64x64 macro
// ============================================================================

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] storage[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

  // a read of the address written in the same cycle returns unknown data
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? {64{1'bx}} : storage[raddr_in];
    end
  end

endmodule
