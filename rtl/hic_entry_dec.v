// ============================================================================
// hic_entry_dec.v : four codewords to translation entry payload
// ============================================================================

`include "hic_defs.vh"

module hic_entry_dec (
    input  wire [  `HIC_ENTRY_W-1:0] entry,
    output wire [`HIC_PAYLOAD_W-1:0] payload,
    output wire [`HIC_PAYLOAD_W-1:0] raw_payload,
    output wire                      any_error,
    output wire                      single_error,
    output wire                      double_error
);

  localparam integer Words = `HIC_ENTRY_W / `HIC_CW_W;

  wire [Words-1:0] word_single;
  wire [Words-1:0] word_double;
  wire [Words-1:0] word_nonzero;

  genvar word;
  generate
    for (word = 0; word < Words; word = word + 1) begin : g_word
      wire [6:0] syndrome;

      hic_secded_dec u_dec (
          .codeword    (entry[word*`HIC_CW_W+:`HIC_CW_W]),
          .data        (payload[word*`HIC_CW_DATA_W+:`HIC_CW_DATA_W]),
          .syndrome    (syndrome),
          .single_error(word_single[word]),
          .double_error(word_double[word])
      );

      assign word_nonzero[word] = |syndrome;

      // raw data bits, no correction
      assign raw_payload[word*`HIC_CW_DATA_W+:`HIC_CW_DATA_W] = {
        entry[word*`HIC_CW_W+33+:31],
        entry[word*`HIC_CW_W+17+:15],
        entry[word*`HIC_CW_W+9+:7],
        entry[word*`HIC_CW_W+5+:3],
        entry[word*`HIC_CW_W+3]
      };
    end
  endgenerate

  assign any_error    = |word_nonzero;
  assign single_error = |word_single & ~|word_double;
  assign double_error = |word_double;

endmodule
