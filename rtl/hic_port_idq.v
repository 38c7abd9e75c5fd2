// ============================================================================
// hic_port_idq.v : per-ID response order lists
// ============================================================================

`include "hic_defs.vh"

module hic_port_idq #(
    parameter integer ENTRIES   = 64,
    parameter integer INDEX_W   = 6,
    parameter integer FREE_LATE = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [ENTRIES*`HIC_ID_W-1:0] entry_id,
    input  wire                         alloc_valid,
    input  wire [          INDEX_W-1:0] alloc_index,
    input  wire [        `HIC_ID_W-1:0] alloc_id,
    input  wire                         free_valid,
    input  wire [          INDEX_W-1:0] free_index,
    input  wire [          INDEX_W-1:0] peek_index,
    output wire [          ENTRIES-1:0] peek_next,
    output wire [          ENTRIES-1:0] head
);

  // ----------------------------------------------------------------------------
  // List state
  // ----------------------------------------------------------------------------
  // tail_reg marks the youngest live entry of each ID, so the list tail of a
  // new entry is found by comparing IDs rather than from a table per ID.
  reg  [INDEX_W-1:0] next_index_reg [0:ENTRIES-1];
  reg  [ENTRIES-1:0] next_valid_reg;
  reg  [ENTRIES-1:0] head_reg;
  reg  [ENTRIES-1:0] tail_reg;

  // ----------------------------------------------------------------------------
  // Tail of the new entry
  // ----------------------------------------------------------------------------
  wire [ENTRIES-1:0] previous_match;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      assign previous_match[entry] = tail_reg[entry] &&
          (entry_id[entry*`HIC_ID_W+:`HIC_ID_W] == alloc_id);
    end
  endgenerate

  wire previous_found = |previous_match;
  wire previous_leaving = free_valid && previous_match[free_index];
  wire previous_live = previous_found && !previous_leaving;
  wire [INDEX_W-1:0] successor_index = next_index_reg[free_index];
  wire successor_valid = next_valid_reg[free_index];

  // ----------------------------------------------------------------------------
  // Link and unlink
  // ----------------------------------------------------------------------------
  wire [ENTRIES-1:0] entry_one = {{(ENTRIES - 1) {1'b0}}, 1'b1};
  wire [ENTRIES-1:0] free_bit = free_valid ? entry_one << free_index : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] alloc_bit = alloc_valid ? entry_one << alloc_index : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] successor_bit = (free_valid && successor_valid) ?
      entry_one << successor_index : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] linked = (alloc_valid && previous_live) ? previous_match : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] replaced = alloc_valid ? previous_match : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] first = previous_live ? {ENTRIES{1'b0}} : alloc_bit;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_valid_reg <= {ENTRIES{1'b0}};
      head_reg       <= {ENTRIES{1'b0}};
      tail_reg       <= {ENTRIES{1'b0}};
    end else begin
      next_valid_reg <= (next_valid_reg & ~free_bit) | linked;
      head_reg       <= (head_reg & ~free_bit & ~alloc_bit) | successor_bit | first;
      tail_reg       <= (tail_reg & ~free_bit & ~replaced) | alloc_bit;
    end
  end

  always @(posedge clk) begin : link_update
    integer index;
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (alloc_valid && previous_match[index]) begin
        next_index_reg[index] <= alloc_index;
      end
    end
  end

  // successor of an entry in service, one-hot
  assign peek_next = next_valid_reg[peek_index] ?
      entry_one << next_index_reg[peek_index] : {ENTRIES{1'b0}};

  // With FREE_LATE the free arrives one cycle after its entry finished, and
  // the heads are shown with that free already applied, so they are the same
  // as with a free in the cycle the entry finished.
  assign head = (FREE_LATE != 0) ? ((head_reg & ~free_bit) | successor_bit) : head_reg;

endmodule
