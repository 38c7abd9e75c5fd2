// ============================================================================
// hic_port_rbuf.v : read buffer and R output register
// ============================================================================

`include "hic_defs.vh"

module hic_port_rbuf #(
    parameter integer SLOTS = `HIC_RD_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // line data into the buffer
    input wire                     write_valid,
    input wire [$clog2(SLOTS)-1:0] write_slot,
    input wire [  `HIC_DATA_W-1:0] write_data,

    // beat read from the buffer
    input  wire                     read_valid,
    input  wire [$clog2(SLOTS)-1:0] read_slot,
    input  wire [    `HIC_ID_W-1:0] read_id,
    input  wire [              1:0] read_resp,
    input  wire                     read_zero,
    input  wire                     read_last,
    output wire                     read_room,

    // beat straight into the R register
    input  wire                   direct_valid,
    input  wire [  `HIC_ID_W-1:0] direct_id,
    input  wire [`HIC_DATA_W-1:0] direct_data,
    input  wire [            1:0] direct_resp,
    input  wire                   direct_last,
    output wire                   direct_room,

    // slot whose beat has left the buffer
    output wire                     free_valid,
    output wire [$clog2(SLOTS)-1:0] free_slot,

    // host R channel
    output wire [  `HIC_ID_W-1:0] s_rid,
    output wire [`HIC_DATA_W-1:0] s_rdata,
    output wire [            1:0] s_rresp,
    output wire                   s_rlast,
    output wire                   s_rvalid,
    input  wire                   s_rready,

    output wire busy
);

  localparam integer SlotW = $clog2(SLOTS);

  reg                    mid_valid_reg;
  reg  [      SlotW-1:0] mid_slot_reg;
  reg  [  `HIC_ID_W-1:0] mid_id_reg;
  reg  [            1:0] mid_resp_reg;
  reg                    mid_last_reg;
  reg                    mid_zero_reg;
  reg                    out_valid_reg;
  reg  [  `HIC_ID_W-1:0] out_id_reg;
  reg  [`HIC_DATA_W-1:0] out_data_reg;
  reg  [            1:0] out_resp_reg;
  reg                    out_last_reg;

  wire                   out_pop = out_valid_reg && s_rready;
  wire                   out_open = !out_valid_reg || out_pop;

  // A beat that cannot move on is read again, because buffer data is only
  // valid in the cycle after its read. Its slot stays taken until it moves.
  wire                   mid_hold = mid_valid_reg && !out_open;

  assign read_room   = !mid_hold;
  assign direct_room = out_open && !mid_valid_reg;

  // ----------------------------------------------------------------------------
  // Read buffer
  // ----------------------------------------------------------------------------
  wire [`HIC_DATA_W-1:0] buffer_data;

  hic_ram_1r1w #(
      .WIDTH(`HIC_DATA_W),
      .DEPTH(SLOTS)
  ) u_buffer (
      .clk  (clk),
      .wen  (write_valid),
      .waddr(write_slot),
      .wdata(write_data),
      .ren  (read_valid || mid_hold),
      .raddr(mid_hold ? mid_slot_reg : read_slot),
      .rdata(buffer_data)
  );

  wire [`HIC_DATA_W-1:0] mid_data = mid_zero_reg ? {`HIC_DATA_W{1'b0}} : buffer_data;

  // ----------------------------------------------------------------------------
  // R output
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      mid_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      mid_valid_reg <= read_valid || mid_hold;
      if (out_open) begin
        out_valid_reg <= mid_valid_reg || direct_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (read_valid) begin
      mid_slot_reg <= read_slot;
      mid_id_reg   <= read_id;
      mid_resp_reg <= read_resp;
      mid_last_reg <= read_last;
      mid_zero_reg <= read_zero;
    end
    if (out_open) begin
      if (mid_valid_reg) begin
        out_id_reg   <= mid_id_reg;
        out_data_reg <= mid_data;
        out_resp_reg <= mid_resp_reg;
        out_last_reg <= mid_last_reg;
      end else begin
        out_id_reg   <= direct_id;
        out_data_reg <= direct_data;
        out_resp_reg <= direct_resp;
        out_last_reg <= direct_last;
      end
    end
  end

  assign free_valid = mid_valid_reg && out_open;
  assign free_slot  = mid_slot_reg;

  assign s_rvalid   = out_valid_reg && rst_n;
  assign s_rid      = out_id_reg;
  assign s_rdata    = out_data_reg;
  assign s_rresp    = out_resp_reg;
  assign s_rlast    = out_last_reg;

  assign busy       = mid_valid_reg || out_valid_reg;

endmodule
