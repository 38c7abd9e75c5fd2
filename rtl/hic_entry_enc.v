// ============================================================================
// hic_entry_enc.v : translation entry payload to four codewords
// ============================================================================

`include "hic_defs.vh"

module hic_entry_enc (
    input  wire [`HIC_PAYLOAD_W-1:0] payload,
    output wire [  `HIC_ENTRY_W-1:0] entry
);

  localparam integer Words = `HIC_ENTRY_W / `HIC_CW_W;

  genvar word;
  generate
    for (word = 0; word < Words; word = word + 1) begin : g_word
      hic_secded_enc u_enc (
          .data    (payload[word*`HIC_CW_DATA_W+:`HIC_CW_DATA_W]),
          .codeword(entry[word*`HIC_CW_W+:`HIC_CW_W])
      );
    end
  endgenerate

endmodule
