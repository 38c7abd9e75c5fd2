// ============================================================================
// hic_heat_decay.v : stored heat decayed to the current epoch
// ============================================================================

module hic_heat_decay (
    input  wire [7:0] heat,
    input  wire [7:0] stamp,
    input  wire [7:0] epoch,
    output wire [7:0] decayed
);

  // Heat halves at every epoch tick, so eight ticks or more leave nothing.
  wire [7:0] elapsed = epoch - stamp;

  assign decayed = (elapsed >= 8'd8) ? 8'd0 : (heat >> elapsed[2:0]);

endmodule
