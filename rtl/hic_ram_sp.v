// ============================================================================
// hic_ram_sp.v : single-port RAM wrapper over ASAP7 fakeram macros
// ============================================================================

module hic_ram_sp #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer AddrW = $clog2(DEPTH);
  localparam integer FlopLimit = 4096;
  localparam integer UseFlops = (WIDTH * DEPTH <= FlopLimit) ? 1 : 0;

  // macro shape by depth
  localparam integer MacroDepth = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
  localparam integer MacroWidth = (MacroDepth == 128) ? 64 : 256;
  localparam integer MacroAddrW = $clog2(MacroDepth);
  localparam integer Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam integer Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam integer RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam integer PaddedW = Columns * MacroWidth;
  localparam integer FullAddrW = (AddrW > MacroAddrW) ? AddrW : MacroAddrW;

  generate
    if (UseFlops != 0) begin : g_flops
      reg [WIDTH-1:0] storage[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          storage[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= storage[addr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [  PaddedW-1:0] wdata_padded;
      wire [FullAddrW-1:0] addr_full;
      if (PaddedW > WIDTH) begin : g_pad_data
        assign wdata_padded = {{(PaddedW - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact_data
        assign wdata_padded = wdata;
      end

      if (FullAddrW > AddrW) begin : g_pad_addr
        assign addr_full = {{(FullAddrW - AddrW) {1'b0}}, addr};
      end else begin : g_exact_addr
        assign addr_full = addr;
      end

      wire [PaddedW-1:0] row_rdata    [0:Rows-1];
      wire [   RowW-1:0] row_select;
      reg  [   RowW-1:0] read_row_reg;

      if (Rows > 1) begin : g_row_select
        assign row_select = addr_full[FullAddrW-1:MacroAddrW];
      end else begin : g_one_row
        assign row_select = 1'b0;
      end

      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row_select;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < Rows; row = row + 1) begin : g_row
        wire row_enable = en && (row_select == row);
        for (column = 0; column < Columns; column = column + 1) begin : g_column
          if (MacroDepth == 64) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(addr_full[MacroAddrW-1:0]),
                .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end else if (MacroDepth == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(addr_full[MacroAddrW-1:0]),
                .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(addr_full[MacroAddrW-1:0]),
                .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
        end
      end

      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];
    end
  endgenerate

endmodule
