// ============================================================================
// hic_port_idq.v : per-ID response order lists
// ============================================================================

`include "hic_defs.vh"

module hic_port_idq #(
    parameter integer ENTRIES = 64,
    parameter integer INDEX_W = 6
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 alloc_valid,
    input  wire [  INDEX_W-1:0] alloc_index,
    input  wire [`HIC_ID_W-1:0] alloc_id,
    input  wire                 free_valid,
    input  wire [  INDEX_W-1:0] free_index,
    input  wire [`HIC_ID_W-1:0] free_id,
    output wire [  ENTRIES-1:0] head
);

  localparam integer Ids = 1 << `HIC_ID_W;

  // ----------------------------------------------------------------------------
  // List state
  // ----------------------------------------------------------------------------
  reg [INDEX_W-1:0] tail_index_reg[0:Ids-1];
  reg [Ids-1:0] tail_valid_reg;
  reg [INDEX_W-1:0] next_index_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] next_valid_reg;
  reg [ENTRIES-1:0] head_reg;

  wire [INDEX_W-1:0] previous_index = tail_index_reg[alloc_id];
  wire previous_leaving = free_valid && (free_index == previous_index);
  wire previous_live = tail_valid_reg[alloc_id] && !previous_leaving;
  wire free_is_tail = tail_valid_reg[free_id] && (tail_index_reg[free_id] == free_index);
  wire [INDEX_W-1:0] successor_index = next_index_reg[free_index];
  wire successor_valid = next_valid_reg[free_index];

  // ----------------------------------------------------------------------------
  // Link and unlink
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_reg <= {Ids{1'b0}};
      next_valid_reg <= {ENTRIES{1'b0}};
      head_reg       <= {ENTRIES{1'b0}};
    end else begin
      if (free_valid) begin
        head_reg[free_index]       <= 1'b0;
        next_valid_reg[free_index] <= 1'b0;
        if (successor_valid) begin
          head_reg[successor_index] <= 1'b1;
        end
        if (free_is_tail) begin
          tail_valid_reg[free_id] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        tail_valid_reg[alloc_id] <= 1'b1;
        head_reg[alloc_index]    <= !previous_live;
        if (previous_live) begin
          next_valid_reg[previous_index] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      tail_index_reg[alloc_id] <= alloc_index;
      if (previous_live) begin
        next_index_reg[previous_index] <= alloc_index;
      end
    end
  end

  assign head = head_reg;

endmodule
