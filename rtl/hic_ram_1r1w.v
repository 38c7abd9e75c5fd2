// ============================================================================
// hic_ram_1r1w.v : one-read one-write RAM wrapper over fakeregfile
// ============================================================================

module hic_ram_1r1w #(
    parameter integer WIDTH      = 64,
    parameter integer DEPTH      = 64,
    parameter integer FLOP_LIMIT = 4096
) (
    input  wire                     clk,
    input  wire                     wen,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer AddrW = $clog2(DEPTH);
  localparam integer UseFlops = (WIDTH * DEPTH <= FLOP_LIMIT) ? 1 : 0;

  // macro shape by depth
  localparam integer MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam integer MacroWidth = (MacroDepth == 32) ? 46 : 64;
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
        if (wen) begin
          storage[waddr] <= wdata;
        end
        if (ren) begin
          rdata_reg <= storage[raddr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [  PaddedW-1:0] wdata_padded;
      wire [FullAddrW-1:0] waddr_full;
      wire [FullAddrW-1:0] raddr_full;
      if (PaddedW > WIDTH) begin : g_pad_data
        assign wdata_padded = {{(PaddedW - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact_data
        assign wdata_padded = wdata;
      end

      if (FullAddrW > AddrW) begin : g_pad_addr
        assign waddr_full = {{(FullAddrW - AddrW) {1'b0}}, waddr};
        assign raddr_full = {{(FullAddrW - AddrW) {1'b0}}, raddr};
      end else begin : g_exact_addr
        assign waddr_full = waddr;
        assign raddr_full = raddr;
      end

      wire [PaddedW-1:0] row_rdata    [0:Rows-1];
      wire [   RowW-1:0] write_row;
      wire [   RowW-1:0] read_row;
      reg  [   RowW-1:0] read_row_reg;

      if (Rows > 1) begin : g_row_select
        assign write_row = waddr_full[FullAddrW-1:MacroAddrW];
        assign read_row  = raddr_full[FullAddrW-1:MacroAddrW];
      end else begin : g_one_row
        assign write_row = 1'b0;
        assign read_row  = 1'b0;
      end

      always @(posedge clk) begin
        if (ren) begin
          read_row_reg <= read_row;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < Rows; row = row + 1) begin : g_row
        wire row_write = wen && (write_row == row);
        wire row_read = ren && (read_row == row);
        for (column = 0; column < Columns; column = column + 1) begin : g_column
          if (MacroDepth == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .raddr_in (raddr_full[MacroAddrW-1:0]),
                .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
                .wen_in   (row_write),
                .waddr_in (waddr_full[MacroAddrW-1:0]),
                .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end else if (MacroDepth == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .raddr_in (raddr_full[MacroAddrW-1:0]),
                .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
                .wen_in   (row_write),
                .waddr_in (waddr_full[MacroAddrW-1:0]),
                .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .raddr_in (raddr_full[MacroAddrW-1:0]),
                .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
                .wen_in   (row_write),
                .waddr_in (waddr_full[MacroAddrW-1:0]),
                .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end
        end
      end

      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];
    end
  endgenerate

endmodule
