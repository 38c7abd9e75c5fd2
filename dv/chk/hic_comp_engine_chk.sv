// ============================================================================
// hic_comp_engine_chk.sv : compressor engine slot and queue checks
// ============================================================================

module hic_comp_engine_chk (
    input wire clk,
    input wire rst_n,

    input wire       in_bound,
    input wire       out_bound,
    input wire       front_slot,
    input wire       back_slot,
    input wire       handover,
    input wire       back_idle,
    input wire       line_take,
    input wire [6:0] lines_taken,

    input wire [1:0] parse_count,
    input wire       parse_ready,
    input wire [1:0] queue_empty,
    input wire [7:0] queue_count,
    input wire       pop_turn,
    input wire [1:0] emit_valid,
    input wire [1:0] emit_pop,

    input wire       line_push,
    input wire       out_full,
    input wire       line_write,
    input wire       out_take,
    input wire [1:0] write_slot,
    input wire [1:0] read_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset history must be known before the first clock edge, so this
  // testbench flag starts from a declared value. A property that reads a
  // past value holds only once rst_n was high at the edge before, because
  // after a reset of one edge that value is from before the reset.
  /* verilator lint_off PROCASSINIT */
  logic running = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) running <= rst_n;

  // --------------------------------------------------------------------------
  // Page slots
  // --------------------------------------------------------------------------
  slots_apart :
  assert property (in_bound && out_bound |-> front_slot != back_slot);
  handover_to_idle :
  assert property (handover |-> back_idle);
  lines_per_job :
  assert property (line_take |-> lines_taken < 7'd64);

  // --------------------------------------------------------------------------
  // Sequence queues
  // --------------------------------------------------------------------------
  // Sequences alternate between the two queues, so their counts differ by at
  // most one and the queue whose turn it is to be read is the fuller one.
  wire [3:0] count_low = queue_count[3:0];
  wire [3:0] count_high = queue_count[7:4];

  queues_balanced :
  assert property (count_low == count_high || count_low == count_high + 4'd1 ||
      count_high == count_low + 4'd1);
  oldest_first :
  assert property ((pop_turn ? count_high : count_low) >= (pop_turn ? count_low : count_high));
  // The parse decides only while the queues have room, and its sequences
  // leave it one cycle after the decision
  parse_waits :
  assert property (running && !$past(parse_ready) |-> parse_count == 2'd0);
  pops_valid :
  assert property ((emit_pop >= 2'd1 |-> emit_valid[0]) and(emit_pop == 2'd2 |-> emit_valid[1]));
  pop_count_legal :
  assert property (emit_pop != 2'd3);

  // --------------------------------------------------------------------------
  // Output line slots
  // --------------------------------------------------------------------------
  // The encoder pushes only into free space, and a slot being read is never
  // written, because the RAM returns undefined data for that read.
  push_has_room :
  assert property (line_push |-> !out_full);
  take_not_written :
  assert property (line_write && out_take |-> write_slot != read_slot);

endmodule

bind hic_comp_engine hic_comp_engine_chk u_engine_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_bound   (in_bound),
    .out_bound  (out_bound),
    .front_slot (front_slot_reg),
    .back_slot  (back_slot_reg),
    .handover   (handover),
    .back_idle  (back_state_reg == 2'd0),
    .line_take  (line_take),
    .lines_taken(lines_taken_reg),
    .parse_count(parse_count),
    .parse_ready(parse_ready),
    .queue_empty(queue_empty),
    .queue_count(queue_count),
    .pop_turn   (pop_turn_reg),
    .emit_valid (emit_valid),
    .emit_pop   (emit_pop),
    .line_push  (line_push),
    .out_full   (out_full),
    .line_write (line_write),
    .out_take   (out_take),
    .write_slot (write_slot_reg),
    .read_slot  (read_slot)
);
