// ============================================================================
// fakeram7_128x64.v : simulation model of the ASAP7 fakeram7_128x64 macro
// ============================================================================

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  reg [63:0] storage[0:127];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage[addr_in];
    end
  end

`ifdef HIC_SIM_HOOKS
  // Testbench hook that reads a row without a port cycle
  function [63:0] peek;
    input [6:0] address;
    begin
      peek = storage[address];
    end
  endfunction
`endif

endmodule
