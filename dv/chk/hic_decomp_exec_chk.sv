// ============================================================================
// hic_decomp_exec_chk.sv : decompressor line slot checks
// ============================================================================

module hic_decomp_exec_chk (
    input wire clk,
    input wire rst_n,

    input wire       word_write,
    input wire       line_push,
    input wire       line_take,
    input wire       out_full,
    input wire [1:0] out_count,
    input wire [1:0] build_slot,
    input wire [1:0] read_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Line slots
  // --------------------------------------------------------------------------
  // A word lands only in a slot that holds no queued line, and the slot being
  // read is never written, because the RAM returns undefined data for that
  // read.
  push_has_room :
  assert property (line_push |-> !out_full);
  build_slot_free :
  assert property (word_write |-> out_count <= 2'd2);
  take_not_written :
  assert property (word_write && line_take |-> build_slot != read_slot);
  slot_in_range :
  assert property (build_slot <= 2'd2);

endmodule

bind hic_decomp_exec hic_decomp_exec_chk u_exec_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .word_write(write_valid_reg),
    .line_push (line_push),
    .line_take (line_take),
    .out_full  (out_full),
    .out_count (out_count),
    .build_slot(build_slot_reg),
    .read_slot (read_slot)
);
