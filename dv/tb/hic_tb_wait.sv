// ============================================================================
// hic_tb_wait.sv : where the cycles of the longest host line went
// ============================================================================

`include "hic_defs.vh"

// Bound into hic_core. Every host line is timed from its lookup to its last
// completion in hic_lock, and each cycle is put in one class. While
// wait_measure is set, the line with the longest time so far leaves its
// classes in the package for the test to print. The judgement of a test
// stays on the host ports, and this only explains a wait.
module hic_tb_wait
  import hic_tb_pkg::*;
#(
    parameter integer STREAMS = 4,
    parameter integer TAGS    = 192,
    parameter integer TASKS   = 64,
    parameter integer ENTRIES = 32,
    parameter integer CTX_W   = `HIC_CTX_W
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [           STREAMS-1:0] lq_valid,
    input wire [           STREAMS-1:0] lq_ready,
    input wire [STREAMS*`HIC_TAG_W-1:0] lq_tag,
    input wire [              TAGS-1:0] held_reg,
    input wire [            TAGS*2-1:0] wait_reg,
    input wire [       TAGS*CTX_W-1:0] hold_ctx_reg,
    input wire [              TAGS-1:0] counted_reg,
    input wire [              TAGS-1:0] finished,
    input wire                          ps_valid,
    input wire [            CTX_W-1:0] ps_ctx,
    input wire [        `HIC_TAG_W-1:0] ps_tag,
    input wire                          dj_valid,
    input wire                          dj_ready,
    input wire [        `HIC_TAG_W-1:0] dj_tag,
    input wire [             TASKS-1:0] task_active,
    input wire [             TASKS-1:0] task_job_pend,
    input wire [           ENTRIES-1:0] lock_busy,
    input wire [ ENTRIES*`HIC_MK_W-1:0] lock_kind
);

  localparam int PortTags = `HIC_RD_SLOTS + `HIC_WR_SLOTS;

  function automatic int tag_index(logic [`HIC_TAG_W-1:0] tag);
    int base;
    base = tag[`HIC_TAG_PORT] ? PortTags : 0;
    if (tag[`HIC_TAG_WRITE]) return base + `HIC_RD_SLOTS + int'(tag[`HIC_WSLOT_W-1:0]);
    return base + int'(tag[`HIC_TAG_SLOT]);
  endfunction

  // ----------------------------------------------------------------------------
  // Per-line record
  // ----------------------------------------------------------------------------
  bit open_line[TAGS];
  longint unsigned since[TAGS];
  longint unsigned part[TAGS][WAIT_CLASSES];
  bit by_promote[TAGS];
  bit by_job[TAGS];
  int promote_ctx[TAGS];
  longint unsigned now;

  // a decompress-only job still waiting for an engine
  wire job_waits = |(task_active[TASKS-1:TASKS/2] & task_job_pend[TASKS-1:TASKS/2]);

  function automatic int classify(int tag);
    int ctx;
    if (held_reg[tag]) begin
      ctx = 0;
      for (int plane = 0; plane < CTX_W; plane++) begin
        ctx |= int'(hold_ctx_reg[plane*TAGS+tag]) << plane;
      end
      case ({wait_reg[TAGS+tag], wait_reg[tag]})
        2'd0: return (task_active[ctx] && task_job_pend[ctx]) ? WAIT_ENGINE : WAIT_COPIER;
        2'd1: return WAIT_LOCK;
        2'd2: return WAIT_FRAME;
        default: return WAIT_LOOKUP;
      endcase
    end
    if (counted_reg[tag]) begin
      if (by_promote[tag])
        return (task_active[promote_ctx[tag]] && task_job_pend[promote_ctx[tag]]) ?
            WAIT_ENGINE : WAIT_COPIER;
      if (by_job[tag]) return job_waits ? WAIT_ENGINE : WAIT_COPIER;
      return WAIT_DOWNSTREAM;
    end
    return WAIT_LOOKUP;
  endfunction

  // ----------------------------------------------------------------------------
  // Lock hold time of each migration kind (HIC-MIG-14)
  // ----------------------------------------------------------------------------
  longint unsigned lock_since[ENTRIES];
  bit              lock_was  [ENTRIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) lock_was[entry] = 1'b0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        automatic int kind = int'(lock_kind[entry*`HIC_MK_W+:`HIC_MK_W]);
        if (lock_busy[entry] && !lock_was[entry]) lock_since[entry] = now;
        if (lock_busy[entry] && now - lock_since[entry] > max_lock_hold[kind])
          max_lock_hold[kind] = now - lock_since[entry];
        lock_was[entry] = lock_busy[entry];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
      for (int tag = 0; tag < TAGS; tag++) open_line[tag] = 1'b0;
    end else begin
      now = now + 1;

      // cycles of the open lines
      for (int tag = 0; tag < TAGS; tag++) begin
        if (open_line[tag]) part[tag][classify(tag)]++;
      end

      // lines that completed
      for (int tag = 0; tag < TAGS; tag++) begin
        if (open_line[tag] && finished[tag]) begin
          open_line[tag] = 1'b0;
          if (wait_measure && now - since[tag] > wait_worst_total) begin
            wait_worst_total = now - since[tag];
            wait_worst_write = ((tag % PortTags) >= `HIC_RD_SLOTS);
            for (int c = 0; c < WAIT_CLASSES; c++) wait_worst_part[c] = part[tag][c];
          end
        end
      end

      // how a dispatched read is served
      if (ps_valid) begin
        by_promote[tag_index(ps_tag)]  = 1'b1;
        promote_ctx[tag_index(ps_tag)] = int'(ps_ctx);
      end
      if (dj_valid && dj_ready) by_job[tag_index(dj_tag)] = 1'b1;

      // new lines
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (lq_valid[stream] && lq_ready[stream]) begin
          automatic int tag = tag_index(lq_tag[stream*`HIC_TAG_W+:`HIC_TAG_W]);
          open_line[tag]  = 1'b1;
          since[tag]      = now;
          by_promote[tag] = 1'b0;
          by_job[tag]     = 1'b0;
          for (int c = 0; c < WAIT_CLASSES; c++) part[tag][c] = 0;
        end
      end
    end
  end

endmodule

bind hic_core hic_tb_wait #(
    .STREAMS(Streams),
    .TASKS  (COPY_TASKS),
    .ENTRIES(LOCK_ENTRIES),
    .CTX_W  (CtxW)
) u_hic_tb_wait (
    .clk          (clk),
    .rst_n        (rst_n),
    .lq_valid     (lq_valid),
    .lq_ready     (lq_ready),
    .lq_tag       (lq_tag),
    .held_reg     (u_lock.u_hold.held_reg),
    .wait_reg     (u_lock.u_hold.wait_reg),
    .hold_ctx_reg (u_lock.u_hold.ctx_reg),
    .counted_reg  (u_lock.u_grace.counted_reg),
    .finished     (u_lock.u_grace.finished),
    .ps_valid     (ps_valid),
    .ps_ctx       (ps_ctx),
    .ps_tag       (ps_tag),
    .dj_valid     (dj_valid),
    .dj_ready     (dj_ready),
    .dj_tag       (dj_tag),
    .task_active  (u_mig.u_copy.t_active),
    .task_job_pend(u_mig.u_copy.t_job_pend),
    .lock_busy    (u_lock.u_table.busy_reg),
    .lock_kind    (u_lock.u_table.kind_reg)
);
