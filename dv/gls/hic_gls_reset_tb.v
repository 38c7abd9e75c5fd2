// ============================================================================
// hic_gls_reset_tb.v : X-start reset check of one unit netlist
// ============================================================================

`timescale 1ns / 1ps

module hic_gls_reset_tb;

  // Two reset edges are what a unit gets from its reset gate when rst_n of
  // the block is low for one edge, so a unit must leave reset after them.
  parameter integer RESET_CYCLES = 2;
  parameter integer CHECK_CYCLES = 16;
  parameter LAYOUT = "unit";

  localparam real HalfPeriod = 1.5;

  reg [8*32-1:0] layout;
  reg            clk;
  reg            rst_n;
  integer        cycle;
  integer        unknown_count;
  integer        checked_count;
  integer        unknown_payloads;

  // Inputs tied, instance and control output checks
`include "hic_gls_harness.vh"

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Reset from X and checks
  // --------------------------------------------------------------------------

  // Every flop and RAM of the netlist starts at X, and rst_n is low from
  // time zero. The checks sample at the falling edge, after the outputs of
  // the previous rising edge have settled.
  initial begin
    layout        = LAYOUT;
    rst_n         = 1'b0;
    cycle         = 0;
    unknown_count = 0;
    checked_count = 0;
    unknown_payloads = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      check_controls;
      @(negedge clk);
      cycle = cycle + 1;
    end
    check_controls;
    count_payloads;
    $display("INFO gls_reset %0s: %0d of %0d payload outputs unknown in the last cycle", layout,
             unknown_payloads, PayloadOutputs);

    if (ControlOutputs == 0) begin
      $display("FAIL gls_reset %0s: no control output found", layout);
    end else if (unknown_count > 0) begin
      $display("FAIL gls_reset %0s: %0d unknown control output samples of %0d", layout,
               unknown_count, checked_count);
    end else begin
      $display("PASS gls_reset %0s: %0d control outputs known in %0d cycles after %0d reset edges",
               layout, ControlOutputs, CHECK_CYCLES + 1, RESET_CYCLES);
    end
    $finish;
  end

endmodule
