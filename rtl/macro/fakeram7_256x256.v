// ============================================================================
// fakeram7_256x256.v : simulation model of the ASAP7 fakeram7_256x256 macro
// ============================================================================

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] storage[0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage[addr_in];
    end
  end

`ifdef HIC_SIM_HOOKS
  // Testbench hook for error injection, never called by the design.
  task flip_bits;
    input [7:0] address;
    input [255:0] mask;
    begin
      storage[address] = storage[address] ^ mask;
    end
  endtask
`endif

endmodule
