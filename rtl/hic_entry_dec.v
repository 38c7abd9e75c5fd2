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
  genvar bit_index;
  generate
    for (word = 0; word < Words; word = word + 1) begin : g_word
      wire [6:0] syndrome;

      hic_secded_dec u_dec (
          .codeword(entry[word*`HIC_CW_W+:`HIC_CW_W]),
          .data    (payload[word*`HIC_CW_DATA_W+:`HIC_CW_DATA_W]),
          .syndrome(syndrome),
          .single_error  (word_single[word]),
          .double_error  (word_double[word])
      );

      assign word_nonzero[word] = |syndrome;

      // raw data bits, no correction
      for (bit_index = 0; bit_index < `HIC_CW_DATA_W; bit_index = bit_index + 1) begin : g_raw
        assign raw_payload[word*`HIC_CW_DATA_W+bit_index] = entry[word*`HIC_CW_W+hic_data_position(
            bit_index
        )];
      end
    end
  endgenerate

  assign any_error = |word_nonzero;
  assign single_error    = |word_single & ~|word_double;
  assign double_error    = |word_double;

  // codeword position of data bit k
  function automatic integer hic_data_position;
    input integer data_bit;
    integer position;
    integer count;
    begin
      hic_data_position = 0;
      count = 0;
      for (position = 1; position < `HIC_CW_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == data_bit) hic_data_position = position;
          count = count + 1;
        end
      end
    end
  endfunction

endmodule
