// ============================================================================
// hic_comp_hist.v : two-page compressor history, unaligned reads
// ============================================================================

module hic_comp_hist (
    input wire clk,
    input wire rst_n,

    // row write
    input wire         s_write_valid,
    input wire [  8:0] s_write_row,
    input wire [127:0] s_write_data,

    // unaligned 16-byte read, data in the next cycle only
    input  wire         s_read_valid,
    input  wire [ 12:0] s_read_addr,
    output wire [127:0] m_read_data
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer RowBytes = 16;
  localparam integer RowW = RowBytes * 8;
  localparam integer BankDepth = 256;
  localparam integer BankAddrW = 8;

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  // Even rows sit in bank 0 and odd rows in bank 1, so the two rows under any
  // unaligned 16-byte window are read in one cycle. The top address bit is
  // the page slot, so one page is written while the other is read. A read
  // past the end of a page wraps to the start of the same page, because the
  // encoder reads from a literal start less its header length.
  wire                 read_slot = s_read_addr[12];
  wire [          7:0] read_row = s_read_addr[11:4];
  wire [BankAddrW-2:0] even_read_row = read_row[7:1] + {{(BankAddrW - 2) {1'b0}}, read_row[0]};
  wire [BankAddrW-1:0] even_read_addr = {read_slot, even_read_row};
  wire [BankAddrW-1:0] odd_read_addr = {read_slot, read_row[7:1]};
  wire                 even_write = s_write_valid && !s_write_row[0];
  wire                 odd_write = s_write_valid && s_write_row[0];
  wire [     RowW-1:0] even_data;
  wire [     RowW-1:0] odd_data;

  hic_ram_1r1w #(
      .WIDTH(RowW),
      .DEPTH(BankDepth)
  ) u_even (
      .clk  (clk),
      .wen  (even_write),
      .waddr(s_write_row[8:1]),
      .wdata(s_write_data),
      .ren  (s_read_valid),
      .raddr(even_read_addr),
      .rdata(even_data)
  );

  hic_ram_1r1w #(
      .WIDTH(RowW),
      .DEPTH(BankDepth)
  ) u_odd (
      .clk  (clk),
      .wen  (odd_write),
      .waddr(s_write_row[8:1]),
      .wdata(s_write_data),
      .ren  (s_read_valid),
      .raddr(odd_read_addr),
      .rdata(odd_data)
  );

  // --------------------------------------------------------------------------
  // Alignment
  // --------------------------------------------------------------------------
  // Read data is valid for the one cycle after its read, and is zero
  // otherwise, so an idle copy does not shift stale rows.
  reg [3:0] byte_offset_reg;
  reg       odd_first_reg;
  reg       read_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_read_valid;
    end
  end

  always @(posedge clk) begin
    if (s_read_valid) begin
      byte_offset_reg <= s_read_addr[3:0];
      odd_first_reg   <= read_row[0];
    end
  end

  reg     [2*RowW-1:0] window;
  reg     [  RowW-1:0] aligned;
  integer              byte_index;

  always @(*) begin
    byte_index = 0;
    window  = {(2 * RowW) {1'b0}};
    aligned = {RowW{1'b0}};
    if (read_valid_reg) begin
      window = odd_first_reg ? {even_data, odd_data} : {odd_data, even_data};
      for (byte_index = 0; byte_index < RowBytes; byte_index = byte_index + 1) begin
        aligned[byte_index*8+:8] = window[({1'b0, byte_offset_reg}+byte_index[4:0])*8+:8];
      end
    end
  end

  assign m_read_data = aligned;

endmodule
