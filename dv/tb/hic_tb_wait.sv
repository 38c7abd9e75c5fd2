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
    parameter integer CTX_W   = `HIC_CTX_W,
    parameter integer SLOTS   = 64,
    parameter integer TASK_W  = 6
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire [                STREAMS-1:0] lq_valid,
    input wire [                STREAMS-1:0] lq_ready,
    input wire [     STREAMS*`HIC_TAG_W-1:0] lq_tag,
    input wire [                   TAGS-1:0] held_reg,
    input wire [                 TAGS*2-1:0] wait_reg,
    input wire [             TAGS*CTX_W-1:0] hold_ctx_reg,
    input wire [                   TAGS-1:0] counted_reg,
    input wire [                   TAGS-1:0] finished,
    input wire                               ps_valid,
    input wire [                  CTX_W-1:0] ps_ctx,
    input wire [             `HIC_TAG_W-1:0] ps_tag,
    input wire                               dj_valid,
    input wire                               dj_ready,
    input wire [             `HIC_TAG_W-1:0] dj_tag,
    input wire [                  TASKS-1:0] task_active,
    input wire [                  TASKS-1:0] task_job_pend,
    input wire [                ENTRIES-1:0] lock_busy,
    input wire [      ENTRIES*`HIC_MK_W-1:0] lock_kind,
    input wire [                        3:0] ctx_phase    [ENTRIES],
    input wire [                        1:0] ctx_pass     [ENTRIES],
    input wire [                ENTRIES-1:0] ctx_waited,
    input wire [          `HIC_MC_BANKS-1:0] mres_valid,
    input wire [    `HIC_MC_BANKS*CTX_W-1:0] mres_ctx,
    input wire [`HIC_MC_BANKS*`HIC_OP_W-1:0] mres_code,
    input wire [`HIC_MC_BANKS*`HIC_OS_W-1:0] mres_status,
    input wire [                        3:0] gp_count,
    input wire                               gp_req,
    input wire                               ts_valid,
    input wire [                 TASK_W-1:0] ts_task,
    input wire                               td_valid,
    input wire [                 TASK_W-1:0] td_task,
    input wire [                 TASK_W-1:0] slot_task    [  SLOTS],
    input wire                               gr_valid,
    input wire                               gr_ready,
    input wire [                        7:0] gr_slot,
    input wire                               gw_valid,
    input wire                               gw_ready,
    input wire [                        7:0] gw_slot,
    input wire                               lc_valid,
    input wire                               lc_ready,
    input wire [                  CTX_W-1:0] lc_ctx,
    input wire                               lcr_valid,
    input wire [                  CTX_W-1:0] lcr_ctx,
    input wire                               lcr_go,
    input wire                               ar_valid,
    input wire                               ar_ok,
    input wire [                  CTX_W-1:0] ar_ctx,
    input wire                               ar_copy,
    input wire [                      127:0] status_bits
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
      case ({
        wait_reg[TAGS+tag], wait_reg[tag]
      })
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


  // ----------------------------------------------------------------------------
  // Lock timeline (+trace_hold=N prints every lock held over N cycles, and
  // +trace_from=C only those released from cycle C on)
  // ----------------------------------------------------------------------------
  int unsigned trace_hold;
  longint unsigned trace_from;
  string trace_text[ENTRIES];
  bit [3:0] trace_phase[ENTRIES];
  bit [1:0] trace_pass[ENTRIES];
  bit trace_waited[ENTRIES];
  int trace_reads[ENTRIES];
  int trace_writes[ENTRIES];
  int trace_claims[ENTRIES];
  int trace_go[ENTRIES];
  longint unsigned trace_first_read[ENTRIES];
  longint unsigned trace_last_write[ENTRIES];
  longint unsigned grace_since;
  longint unsigned grace_longest;
  bit grace_open;
  bit [3:0] gp_last;
  int trace_printed;
  bit trace_was[ENTRIES];
  longint unsigned trace_since[ENTRIES];

  initial begin
    trace_hold = 0;
    trace_from = 0;
    void'($value$plusargs("trace_from=%d", trace_from));
    trace_printed = 0;
    void'($value$plusargs("trace_hold=%d", trace_hold));
  end

  function automatic void trace_add(int entry, string text);
    if (trace_text[entry].len() < 6000)
      trace_text[entry] = $sformatf("%s %0d:%s", trace_text[entry], now - trace_since[entry], text);
  endfunction

  always @(posedge clk) begin
    if (rst_n && trace_hold != 0) begin
      // grace periods
      if (gp_count != gp_last) begin
        if (now - grace_since > grace_longest) grace_longest = now - grace_since;
        grace_since = now;
      end
      gp_last = gp_count;

      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (lock_busy[entry] && !trace_was[entry]) begin
          trace_since[entry] = now;
          trace_text[entry] =
              $sformatf("kind %0d ph %0d", lock_kind[entry*`HIC_MK_W+:`HIC_MK_W], ctx_phase[entry]);
          trace_reads[entry] = 0;
          trace_writes[entry] = 0;
          trace_claims[entry] = 0;
          trace_go[entry] = 0;
          trace_waited[entry] = 1'b0;
          trace_first_read[entry] = 0;
          trace_last_write[entry] = 0;
          trace_phase[entry] = ctx_phase[entry];
          trace_pass[entry] = ctx_pass[entry];
        end
        if (lock_busy[entry] || trace_was[entry]) begin
          if (ctx_phase[entry] != trace_phase[entry])
            trace_add(entry, $sformatf("ph%0d", ctx_phase[entry]));
          if (ctx_pass[entry] != trace_pass[entry])
            trace_add(entry, $sformatf("pass%0d", ctx_pass[entry]));
          if (ctx_waited[entry] != trace_waited[entry])
            trace_add(entry, ctx_waited[entry] ? "held+" : "held-");
          if (ctx_phase[entry] == 4'd3 && gp_count != gp_last)
            trace_add(entry, $sformatf("gp%0d", gp_count));
        end
        trace_phase[entry]  = ctx_phase[entry];
        trace_pass[entry]   = ctx_pass[entry];
        trace_waited[entry] = ctx_waited[entry];
      end

      for (int lane = 0; lane < `HIC_MC_BANKS; lane++) begin
        if (mres_valid[lane]) begin
          automatic int entry = int'(mres_ctx[lane*CTX_W+:CTX_W]);
          trace_add(entry, $sformatf(
                    "op%0d=os%0d",
                    mres_code[lane*`HIC_OP_W+:`HIC_OP_W],
                    mres_status[lane*`HIC_OS_W+:`HIC_OS_W]
                    ));
        end
      end
      if (ts_valid && int'(ts_task) < ENTRIES) trace_add(int'(ts_task), "task");
      if (td_valid && int'(td_task) < ENTRIES)
        trace_add(int'(td_task), $sformatf(
                  "done(r%0d w%0d c%0d g%0d)",
                  trace_reads[td_task],
                  trace_writes[td_task],
                  trace_claims[td_task],
                  trace_go[td_task]
                  ));
      if (ar_valid && !ar_copy) trace_add(int'(ar_ctx), ar_ok ? "alloc" : "nospace");
      if (gr_valid && gr_ready && int'(slot_task[gr_slot]) < ENTRIES) begin
        automatic int entry = int'(slot_task[gr_slot]);
        if (trace_reads[entry] == 0) trace_add(entry, "rd0");
        trace_reads[entry]++;
      end
      if (gw_valid && gw_ready && int'(slot_task[gw_slot]) < ENTRIES) begin
        automatic int entry = int'(slot_task[gw_slot]);
        if (trace_writes[entry] == 0) trace_add(entry, "wr0");
        trace_writes[entry]++;
        trace_last_write[entry] = now - trace_since[entry];
      end
      if (lc_valid && lc_ready) trace_claims[lc_ctx]++;
      if (lcr_valid && lcr_go) trace_go[lcr_ctx]++;

      // global state every 500 cycles
      if (now % 500 == 0) begin
        automatic int busy = 0;
        automatic int pend = 0;
        automatic int holds = 0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          busy += lock_busy[entry];
          pend += status_bits[32+entry];
          holds += ctx_waited[entry];
        end
        $display(
            "TSTAT %0d gp %0d locks %0d waited %0d freepend %0d gpreq %0d afv %0d afr %0d slots %0d wq %0d rq %0d dq %0d yq %0d kq %0d go %0d eng %b areq %0d",
            now, gp_count, busy, holds, pend, status_bits[3:0], status_bits[4], status_bits[5],
            status_bits[71:64], status_bits[79:72], status_bits[87:80], status_bits[95:88],
            status_bits[103:96], status_bits[111:104], status_bits[119:112], status_bits[123:120],
            status_bits[124]);
      end

      // print at the release
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!lock_busy[entry] && trace_was[entry] && now - trace_since[entry] > trace_hold &&
            now >= trace_from && trace_printed < 40) begin
          trace_printed++;
          $display("TRACE lock %0d held %0d at %0d (last write %0d, longest grace %0d): %s", entry,
                   now - trace_since[entry], now, trace_last_write[entry], grace_longest,
                   trace_text[entry]);
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) trace_was[entry] = lock_busy[entry];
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

// A gate-level lock, migration or decompress unit has none of the names
// read below, so the trace is left out with it.
`ifdef HIC_GLS_LOCK
`define HIC_TB_WAIT_OFF
`endif
`ifdef HIC_GLS_MIG
`define HIC_TB_WAIT_OFF
`endif
`ifdef HIC_GLS_DECOMP
`define HIC_TB_WAIT_OFF
`endif

`ifndef HIC_TB_WAIT_OFF
bind hic_core hic_tb_wait #(
    .STREAMS(Streams),
    .TASKS  (COPY_TASKS),
    .ENTRIES(LOCK_ENTRIES),
    .CTX_W  (CtxW),
    .SLOTS  (COPY_SLOTS),
    .TASK_W (TaskW)
) u_hic_tb_wait (
    .clk(clk),
    .rst_n(rst_n),
    .lq_valid(lq_valid),
    .lq_ready(lq_ready),
    .lq_tag(lq_tag),
    .held_reg(u_lock.u_hold.held_reg),
    .wait_reg(u_lock.u_hold.wait_reg),
    .hold_ctx_reg(u_lock.u_hold.ctx_reg),
    .counted_reg(u_lock.u_grace.counted_reg),
    .finished(u_lock.u_grace.finished),
    .ps_valid(ps_valid),
    .ps_ctx(ps_ctx),
    .ps_tag(ps_tag),
    .dj_valid(dj_valid),
    .dj_ready(dj_ready),
    .dj_tag(dj_tag),
    .task_active(u_mig.u_copy.u_task.t_active),
    .task_job_pend(u_mig.u_copy.u_task.t_job_pend),
    .lock_busy(u_lock.u_table.busy_reg),
    .lock_kind(u_lock.u_table.kind_reg),
    .ctx_phase(u_mig.u_ctx.phase),
    .ctx_pass(u_mig.u_ctx.pass),
    .ctx_waited(ctx_waited),
    .mres_valid(mres_valid),
    .mres_ctx(mres_ctx),
    .mres_code(mres_code),
    .mres_status(mres_status),
    .gp_count(gp_count),
    .gp_req(gp_req),
    .ts_valid(u_mig.ctx_ts_valid),
    .ts_task(u_mig.ctx_ts_task),
    .td_valid(u_mig.td_valid),
    .td_task(u_mig.td_task),
    .slot_task(u_mig.u_copy.u_line.s_task),
    .gr_valid(u_mig.u_copy.gr_valid),
    .gr_ready(u_mig.u_copy.gr_ready),
    .gr_slot(8'(u_mig.u_copy.rq_slot)),
    .gw_valid(u_mig.u_copy.gw_valid),
    .gw_ready(u_mig.u_copy.gw_ready),
    .gw_slot(8'(u_mig.u_copy.ws_tag)),
    .lc_valid(lc_valid),
    .lc_ready(lc_ready),
    .lc_ctx(lc_ctx),
    .lcr_valid(lcr_valid),
    .lcr_ctx(lcr_ctx),
    .lcr_go(lcr_go),
    .ar_valid(u_mig.u_ctx.ar_valid),
    .ar_ok(u_mig.u_ctx.ar_ok),
    .ar_ctx(u_mig.u_ctx.route_ctx),
    .ar_copy(u_mig.u_ctx.route_copy),
    .status_bits({
      3'd0,
`ifdef HIC_GLS_ALLOC
      1'b0,
`else
      u_alloc.req_valid_reg,
`endif
      u_decomp.busy_reg,
      3'd0,
      u_mig.u_copy.go_count,
      8'(u_mig.u_copy.u_line.kq_count),
      8'(u_mig.u_copy.u_line.yq_count),
      8'(u_mig.u_copy.u_line.dq_count),
      8'(u_mig.u_copy.rq_count),
      8'(u_mig.u_copy.u_line.wq_count),
      8'(u_mig.u_copy.u_line.free_count_reg),
      u_mig.u_ctx.free_pend,
      26'd0,
      u_mig.u_ctx.af_ready,
      u_mig.u_ctx.af_valid,
      3'd0,
      u_mig.u_ctx.gp_req
    })
);
`endif
