// ============================================================================
// hic_mc_tb_pkg.sv : entry codec and constants for the cache testbench
// ============================================================================

package hic_mc_tb_pkg;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int LANES = 4;
  localparam int CW_W = 64;
  localparam int DATA_W = 57;
  localparam int WORDS = 4;
  localparam int PAYLOAD_W = 228;
  localparam int ENTRY_W = 256;
  localparam int LINE_W = 34;
  localparam int PAGE_W = 28;
  localparam int TAG_W = 8;

  // Dispatch kinds
  localparam bit [1:0] KIND_OK = 2'd0;
  localparam bit [1:0] KIND_UNCORR = 2'd1;
  localparam bit [1:0] KIND_FILL_ERR = 2'd2;
  localparam bit [1:0] KIND_PINNED = 2'd3;

  // Entry states and error codes
  localparam bit [2:0] STATE_ERROR = 3'd4;
  localparam bit [7:0] EC_META_UNC = 8'h06;
  localparam bit [7:0] EC_META_FILL = 8'h07;
  localparam bit [7:0] EC_META_WB = 8'h08;
  localparam bit [7:0] EC_PINNED = 8'h09;

  typedef bit [PAYLOAD_W-1:0] payload_t;
  typedef bit [ENTRY_W-1:0] entry_t;

  // Decode status of one entry
  typedef enum int {
    ENTRY_CLEAN  = 0,
    ENTRY_SINGLE = 1,
    ENTRY_DOUBLE = 2
  } entry_status_t;

  // --------------------------------------------------------------------------
  // SECDED (64,57)
  // --------------------------------------------------------------------------
  // The codec functions are kept out of line. Verilator otherwise inlines and
  // unrolls them at every call site, and the generated C++ no longer compiles
  // in reasonable time.
  function automatic bit is_power_of_two(int value);
    /*verilator no_inline_task*/
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic bit [CW_W-1:0] secded_encode(bit [DATA_W-1:0] data);
    /*verilator no_inline_task*/
    bit [CW_W-1:0] codeword;
    int k;
    codeword = '0;
    k = 0;
    for (int position = 1; position < CW_W; position++) begin
      if (!is_power_of_two(position)) begin
        codeword[position] = data[k];
        k++;
      end
    end
    for (int j = 0; j < 6; j++) begin
      bit check;
      check = 1'b0;
      for (int position = 1; position < CW_W; position++)
      if (!is_power_of_two(position) && position[j]) check ^= codeword[position];
      codeword[1<<j] = check;
    end
    codeword[0] = ^codeword[CW_W-1:1];
    return codeword;
  endfunction

  // Returns the corrected data and 0 clean, 1 single, 2 double
  function automatic int secded_decode(input bit [CW_W-1:0] codeword, output bit [DATA_W-1:0] data);
    /*verilator no_inline_task*/
    bit [5:0] syndrome;
    bit parity;
    bit [CW_W-1:0] fixed;
    int k;
    int status;
    syndrome = '0;
    for (int position = 1; position < CW_W; position++)
    if (codeword[position]) syndrome ^= position[5:0];
    parity = ^codeword;
    fixed  = codeword;
    if (parity) begin
      fixed[syndrome] = ~fixed[syndrome];
      status = 1;
    end else if (syndrome != 0) begin
      status = 2;
    end else begin
      status = 0;
    end
    k = 0;
    data = '0;
    for (int position = 1; position < CW_W; position++) begin
      if (!is_power_of_two(position)) begin
        data[k] = fixed[position];
        k++;
      end
    end
    return status;
  endfunction

  // --------------------------------------------------------------------------
  // Translation entry
  // --------------------------------------------------------------------------
  function automatic entry_t entry_encode(payload_t payload);
    /*verilator no_inline_task*/
    entry_t entry;
    for (int w = 0; w < WORDS; w++) begin
      bit [DATA_W-1:0] data;
      for (int k = 0; k < DATA_W; k++) data[k] = payload[w*DATA_W+k];
      entry[w*CW_W+:CW_W] = secded_encode(data);
    end
    return entry;
  endfunction

  function automatic entry_status_t entry_decode(input entry_t entry, output payload_t payload);
    /*verilator no_inline_task*/
    int worst;
    int singles;
    worst   = 0;
    singles = 0;
    payload = '0;
    for (int w = 0; w < WORDS; w++) begin
      bit [DATA_W-1:0] data;
      int status;
      status = secded_decode(entry[w*CW_W+:CW_W], data);
      for (int k = 0; k < DATA_W; k++) payload[w*DATA_W+k] = data[k];
      if (status == 2) worst = 2;
      else if (status == 1) singles++;
    end
    if (worst == 2) return ENTRY_DOUBLE;
    if (singles != 0) return ENTRY_SINGLE;
    return ENTRY_CLEAN;
  endfunction

  // Known vectors of the interface specification
  function automatic int codec_self_test();
    /*verilator no_inline_task*/
    int errors;
    payload_t near_page;
    entry_t encoded;
    errors = 0;
    if (secded_encode(57'h1) != 64'h000000000000000F) errors++;
    if (secded_encode(57'h2) != 64'h0000000000000033) errors++;
    if (secded_encode('0) != '0) errors++;
    near_page = '0;
    near_page[59:32] = 28'h1234;
    near_page[2:0] = 3'd1;
    encoded = entry_encode(near_page);
    if (encoded[63:0] != 64'h00091A010000011C || encoded[255:64] != '0) errors++;
    return errors;
  endfunction

  function automatic payload_t random_payload();
    /*verilator no_inline_task*/
    bit [ENTRY_W-1:0] bits;
    for (int i = 0; i < ENTRY_W; i += 32) bits[i+:32] = $urandom;
    return bits[PAYLOAD_W-1:0];
  endfunction

endpackage
