// ============================================================================
// hic_port_haz.v : same-line hazard table of both host ports
// ============================================================================

`include "hic_defs.vh"

module hic_port_haz #(
    parameter integer KEY_W    = 12,
    parameter integer RD_SLOTS = `HIC_RD_SLOTS,
    parameter integer WR_SLOTS = `HIC_WR_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // bursts accepted this cycle
    input wire                           rd0_insert,
    input wire [        `HIC_SLOT_W-1:0] rd0_index,
    input wire [              KEY_W-1:0] rd0_key,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] rd0_low,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] rd0_high,
    input wire                           wr0_insert,
    input wire [       `HIC_WSLOT_W-1:0] wr0_index,
    input wire [              KEY_W-1:0] wr0_key,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] wr0_low,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] wr0_high,
    input wire                           rd1_insert,
    input wire [        `HIC_SLOT_W-1:0] rd1_index,
    input wire [              KEY_W-1:0] rd1_key,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] rd1_low,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] rd1_high,
    input wire                           wr1_insert,
    input wire [       `HIC_WSLOT_W-1:0] wr1_index,
    input wire [              KEY_W-1:0] wr1_key,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] wr1_low,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] wr1_high,

    // entries whose lines have all completed
    input wire [2*RD_SLOTS-1:0] release_rd,
    input wire [2*WR_SLOTS-1:0] release_wr,

    // older conflicting entries of each new burst
    output wire [2*WR_SLOTS-1:0] rd0_wait_wr,
    output wire [2*WR_SLOTS-1:0] rd1_wait_wr,
    output wire [2*WR_SLOTS-1:0] wr0_wait_wr,
    output wire [2*RD_SLOTS-1:0] wr0_wait_rd,
    output wire [2*WR_SLOTS-1:0] wr1_wait_wr,
    output wire [2*RD_SLOTS-1:0] wr1_wait_rd
);

  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer RdEntries = 2 * RD_SLOTS;
  localparam integer WrEntries = 2 * WR_SLOTS;
  localparam integer RdIndexW = $clog2(RD_SLOTS);
  localparam integer WrIndexW = $clog2(WR_SLOTS);

  // ----------------------------------------------------------------------------
  // Entry table
  // ----------------------------------------------------------------------------
  reg [KEY_W-1:0] rd_key_reg[0:RdEntries-1];
  reg [LineW-1:0] rd_low_reg[0:RdEntries-1];
  reg [LineW-1:0] rd_high_reg[0:RdEntries-1];
  reg [RdEntries-1:0] rd_valid_reg;
  reg [KEY_W-1:0] wr_key_reg[0:WrEntries-1];
  reg [LineW-1:0] wr_low_reg[0:WrEntries-1];
  reg [LineW-1:0] wr_high_reg[0:WrEntries-1];
  reg [WrEntries-1:0] wr_valid_reg;

  wire [RdEntries-1:0] rd_live = rd_valid_reg & ~release_rd;
  wire [WrEntries-1:0] wr_live = wr_valid_reg & ~release_wr;

  // An entry is {port, slot}, and a reduced port leaves the high slot bits zero.
  wire [RdIndexW:0] rd0_entry = {1'b0, rd0_index[RdIndexW-1:0]};
  wire [RdIndexW:0] rd1_entry = {1'b1, rd1_index[RdIndexW-1:0]};
  wire [WrIndexW:0] wr0_entry = {1'b0, wr0_index[WrIndexW-1:0]};
  wire [WrIndexW:0] wr1_entry = {1'b1, wr1_index[WrIndexW-1:0]};
  wire unused_index_high = ^{rd0_index, rd1_index, wr0_index, wr1_index};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= {RdEntries{1'b0}};
      wr_valid_reg <= {WrEntries{1'b0}};
    end else begin
      rd_valid_reg <= rd_valid_reg & ~release_rd;
      wr_valid_reg <= wr_valid_reg & ~release_wr;
      if (rd0_insert) begin
        rd_valid_reg[rd0_entry] <= 1'b1;
      end
      if (rd1_insert) begin
        rd_valid_reg[rd1_entry] <= 1'b1;
      end
      if (wr0_insert) begin
        wr_valid_reg[wr0_entry] <= 1'b1;
      end
      if (wr1_insert) begin
        wr_valid_reg[wr1_entry] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd0_insert) begin
      rd_key_reg[rd0_entry]  <= rd0_key;
      rd_low_reg[rd0_entry]  <= rd0_low;
      rd_high_reg[rd0_entry] <= rd0_high;
    end
    if (rd1_insert) begin
      rd_key_reg[rd1_entry]  <= rd1_key;
      rd_low_reg[rd1_entry]  <= rd1_low;
      rd_high_reg[rd1_entry] <= rd1_high;
    end
    if (wr0_insert) begin
      wr_key_reg[wr0_entry]  <= wr0_key;
      wr_low_reg[wr0_entry]  <= wr0_low;
      wr_high_reg[wr0_entry] <= wr0_high;
    end
    if (wr1_insert) begin
      wr_key_reg[wr1_entry]  <= wr1_key;
      wr_low_reg[wr1_entry]  <= wr1_low;
      wr_high_reg[wr1_entry] <= wr1_high;
    end
  end

  // ----------------------------------------------------------------------------
  // Range compare
  // ----------------------------------------------------------------------------
  function automatic overlap;
    input [KEY_W-1:0] key_a;
    input [LineW-1:0] low_a;
    input [LineW-1:0] high_a;
    input [KEY_W-1:0] key_b;
    input [LineW-1:0] low_b;
    input [LineW-1:0] high_b;
    begin
      overlap = (key_a == key_b) && (low_a <= high_b) && (low_b <= high_a);
    end
  endfunction

  reg [WrEntries-1:0] rd0_table_wr;
  reg [WrEntries-1:0] rd1_table_wr;
  reg [WrEntries-1:0] wr0_table_wr;
  reg [WrEntries-1:0] wr1_table_wr;
  reg [RdEntries-1:0] wr0_table_rd;
  reg [RdEntries-1:0] wr1_table_rd;
  integer entry;

  always @* begin
    for (entry = 0; entry < WrEntries; entry = entry + 1) begin
      rd0_table_wr[entry] = wr_live[entry] && overlap(
          wr_key_reg[entry], wr_low_reg[entry], wr_high_reg[entry], rd0_key, rd0_low, rd0_high);
      rd1_table_wr[entry] = wr_live[entry] && overlap(
          wr_key_reg[entry], wr_low_reg[entry], wr_high_reg[entry], rd1_key, rd1_low, rd1_high);
      wr0_table_wr[entry] = wr_live[entry] && overlap(
          wr_key_reg[entry], wr_low_reg[entry], wr_high_reg[entry], wr0_key, wr0_low, wr0_high);
      wr1_table_wr[entry] = wr_live[entry] && overlap(
          wr_key_reg[entry], wr_low_reg[entry], wr_high_reg[entry], wr1_key, wr1_low, wr1_high);
    end
    for (entry = 0; entry < RdEntries; entry = entry + 1) begin
      wr0_table_rd[entry] = rd_live[entry] && overlap(
          rd_key_reg[entry], rd_low_reg[entry], rd_high_reg[entry], wr0_key, wr0_low, wr0_high);
      wr1_table_rd[entry] = rd_live[entry] && overlap(
          rd_key_reg[entry], rd_low_reg[entry], rd_high_reg[entry], wr1_key, wr1_low, wr1_high);
    end
  end

  // ----------------------------------------------------------------------------
  // Same-cycle order: port 0 write, port 0 read, port 1 write, port 1 read
  // ----------------------------------------------------------------------------
  wire rd0_after_wr0 = wr0_insert && overlap(
      wr0_key, wr0_low, wr0_high, rd0_key, rd0_low, rd0_high
  );
  wire wr1_after_wr0 = wr0_insert && overlap(
      wr0_key, wr0_low, wr0_high, wr1_key, wr1_low, wr1_high
  );
  wire wr1_after_rd0 = rd0_insert && overlap(
      rd0_key, rd0_low, rd0_high, wr1_key, wr1_low, wr1_high
  );
  wire rd1_after_wr0 = wr0_insert && overlap(
      wr0_key, wr0_low, wr0_high, rd1_key, rd1_low, rd1_high
  );
  wire rd1_after_wr1 = wr1_insert && overlap(
      wr1_key, wr1_low, wr1_high, rd1_key, rd1_low, rd1_high
  );

  wire [WrEntries-1:0] wr0_new_bit = {{(WrEntries - 1) {1'b0}}, 1'b1} << wr0_entry;
  wire [WrEntries-1:0] wr1_new_bit = {{(WrEntries - 1) {1'b0}}, 1'b1} << wr1_entry;
  wire [RdEntries-1:0] rd0_new_bit = {{(RdEntries - 1) {1'b0}}, 1'b1} << rd0_entry;

  assign rd0_wait_wr = rd0_table_wr | (rd0_after_wr0 ? wr0_new_bit : {WrEntries{1'b0}});
  assign wr0_wait_wr = wr0_table_wr;
  assign wr0_wait_rd = wr0_table_rd;
  assign wr1_wait_wr = wr1_table_wr | (wr1_after_wr0 ? wr0_new_bit : {WrEntries{1'b0}});
  assign wr1_wait_rd = wr1_table_rd | (wr1_after_rd0 ? rd0_new_bit : {RdEntries{1'b0}});
  assign rd1_wait_wr = rd1_table_wr | (rd1_after_wr0 ? wr0_new_bit : {WrEntries{1'b0}}) |
      (rd1_after_wr1 ? wr1_new_bit : {WrEntries{1'b0}});

endmodule
