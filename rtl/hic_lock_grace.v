// ============================================================================
// hic_lock_grace.v : two-epoch demand counts and grace periods
// ============================================================================

`include "hic_defs.vh"

module hic_lock_grace #(
    parameter integer TAGS        = 192,
    parameter integer INDEX_W     = 8,
    parameter integer PORT_TAGS   = 96,
    parameter integer WRITE_FIRST = 64,
    parameter integer LANES       = 4,
    parameter integer DONES       = 2
) (
    input wire clk,
    input wire rst_n,

    // demand accesses counted at dispatch
    input wire [        LANES-1:0] count_valid,
    input wire [LANES*INDEX_W-1:0] count_index,

    // completions
    input wire [                   1:0] rr_valid,
    input wire [     2*`HIC_SLOT_W-1:0] rr_slot,
    input wire [             DONES-1:0] br_valid,
    input wire [DONES*`HIC_WSLOT_W-1:0] br_slot,
    input wire                          fr_valid,
    input wire                          fr_ready,
    input wire [           INDEX_W-1:0] fr_index,

    // grace periods
    input  wire       gp_req,
    output wire [3:0] gp_count
);

  localparam integer CountW = INDEX_W + 1;

  reg  [  TAGS-1:0] counted_reg;
  reg  [  TAGS-1:0] epoch_of_reg;
  reg  [CountW-1:0] count_reg    [0:1];
  reg               epoch_reg;
  reg               waiting_reg;
  reg  [       3:0] periods_reg;

  // ----------------------------------------------------------------------------
  // Completion events by tag index
  // ----------------------------------------------------------------------------
  wire [  TAGS-1:0] done;
  wire [  TAGS-1:0] start;

  genvar tag;
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_event
      localparam integer Port = tag / PORT_TAGS;
      localparam integer Offset = tag % PORT_TAGS;
      wire returned;
      reg  counted_here;

      if (Offset < WRITE_FIRST) begin : g_read
        assign returned = rr_valid[Port] &&
            (rr_slot[Port*`HIC_SLOT_W+:`HIC_SLOT_W] == Offset[`HIC_SLOT_W-1:0]);
      end else begin : g_write
        localparam integer Slot = Offset - WRITE_FIRST;
        reg write_returned;

        always @(*) begin : b_returned
          integer lane;
          write_returned = 1'b0;
          for (lane = Port; lane < DONES; lane = lane + 2) begin
            if (br_valid[lane] &&
                (br_slot[lane*`HIC_WSLOT_W+:`HIC_WSLOT_W] == Slot[`HIC_WSLOT_W-1:0])) begin
              write_returned = 1'b1;
            end
          end
        end

        assign returned = write_returned;
      end

      always @(*) begin : b_start
        integer index;
        counted_here = 1'b0;
        for (index = 0; index < LANES; index = index + 1) begin
          if (count_valid[index] && count_index[index*INDEX_W+:INDEX_W] == tag) begin
            counted_here = 1'b1;
          end
        end
      end

      assign done[tag]  = returned || (fr_valid && fr_ready && fr_index == tag);
      assign start[tag] = counted_here;
    end
  endgenerate

  wire [TAGS-1:0] finished = done & counted_reg;

  // ----------------------------------------------------------------------------
  // Per-tag epoch
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      counted_reg  <= {TAGS{1'b0}};
      epoch_of_reg <= {TAGS{1'b0}};
    end else begin
      counted_reg  <= (counted_reg & ~finished) | start;
      epoch_of_reg <= (epoch_of_reg & ~start) | (start & {TAGS{epoch_reg}});
    end
  end

  // ----------------------------------------------------------------------------
  // Epoch counts
  // ----------------------------------------------------------------------------
  // Only the completions of this cycle can finish, so the counts are taken
  // from those events by index rather than from the whole tag mask. A
  // forwarded line that names the tag of a read return in the same cycle
  // counts once.
  localparam integer Events = 3 + DONES;
  localparam integer ForwardEvent = 2 + DONES;

  wire [        Events-1:0] event_valid;
  wire [Events*INDEX_W-1:0] event_index;

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port_event
      localparam integer ReadBase = port * PORT_TAGS;

      assign event_valid[port] = rr_valid[port];
      assign event_index[port*INDEX_W+:INDEX_W] =
          ReadBase[INDEX_W-1:0] + {{(INDEX_W - `HIC_SLOT_W) {1'b0}}, rr_slot[port*`HIC_SLOT_W+:`HIC_SLOT_W]};
    end
  endgenerate

  genvar done_lane;
  generate
    for (done_lane = 0; done_lane < DONES; done_lane = done_lane + 1) begin : g_write_event
      localparam integer WriteBase = (done_lane % 2) * PORT_TAGS + WRITE_FIRST;

      assign event_valid[2+done_lane] = br_valid[done_lane];
      assign event_index[(2+done_lane)*INDEX_W+:INDEX_W] =
          WriteBase[INDEX_W-1:0] + {{(INDEX_W - `HIC_WSLOT_W) {1'b0}},
          br_slot[done_lane*`HIC_WSLOT_W+:`HIC_WSLOT_W]};
    end
  endgenerate

  wire fr_doubled = (rr_valid[0] && (fr_index == event_index[0*INDEX_W+:INDEX_W])) ||
                    (rr_valid[1] && (fr_index == event_index[1*INDEX_W+:INDEX_W]));

  assign event_valid[ForwardEvent] = fr_valid && fr_ready && !fr_doubled;
  assign event_index[ForwardEvent*INDEX_W+:INDEX_W] = fr_index;

  reg [CountW-1:0] arrivals;
  reg [CountW-1:0] leaving  [0:1];

  always @(*) begin : b_counts
    integer index;
    reg [INDEX_W-1:0] tag_index;
    arrivals   = {CountW{1'b0}};
    leaving[0] = {CountW{1'b0}};
    leaving[1] = {CountW{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      arrivals = arrivals + {{(CountW - 1) {1'b0}}, count_valid[index]};
    end
    for (index = 0; index < Events; index = index + 1) begin
      tag_index = event_index[index*INDEX_W+:INDEX_W];
      if (event_valid[index] && counted_reg[tag_index]) begin
        if (epoch_of_reg[tag_index]) begin
          leaving[1] = leaving[1] + 1'b1;
        end else begin
          leaving[0] = leaving[0] + 1'b1;
        end
      end
    end
  end

  // Each count is summed with every possible number of arrivals ahead of the
  // dispatch decision, which then selects one sum with an AND-OR. Yosys
  // shares adders that feed a mux, which would put the add after the
  // decision again.
  reg [CountW-1:0] count_next[0:1];

  always @(*) begin : b_count_next
    integer side;
    integer total;
    reg [CountW-1:0] base;
    for (side = 0; side < 2; side = side + 1) begin
      base = count_reg[side] - leaving[side];
      count_next[side] = {CountW{1'b0}};
      for (total = 0; total <= LANES; total = total + 1) begin
        count_next[side] = count_next[side] | ((base + total[CountW-1:0]) &
            {CountW{(epoch_reg == side[0]) ? (arrivals == total[CountW-1:0]) : (total == 0)}});
      end
    end
  end

  // Accesses dispatched in the cycle that flips the epoch still count in the
  // old epoch, so the period also waits for them.
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg[0] <= {CountW{1'b0}};
      count_reg[1] <= {CountW{1'b0}};
    end else begin
      count_reg[0] <= count_next[0];
      count_reg[1] <= count_next[1];
    end
  end

  // ----------------------------------------------------------------------------
  // Grace period sequencer
  // ----------------------------------------------------------------------------
  wire old_empty = (count_reg[~epoch_reg] == {CountW{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg   <= 1'b0;
      waiting_reg <= 1'b0;
      periods_reg <= 4'd0;
    end else if (waiting_reg) begin
      if (old_empty) begin
        waiting_reg <= 1'b0;
        periods_reg <= periods_reg + 4'd1;
      end
    end else if (gp_req) begin
      epoch_reg   <= ~epoch_reg;
      waiting_reg <= 1'b1;
    end
  end

  assign gp_count = periods_reg;

endmodule
