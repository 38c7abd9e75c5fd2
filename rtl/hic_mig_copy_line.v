// ============================================================================
// hic_mig_copy_line.v : copier line slots, line buffer and engine feeds
// ============================================================================

`include "hic_defs.vh"

module hic_mig_copy_line #(
    parameter integer CONTEXTS = `HIC_LK_ENTRIES,
    parameter integer TASKS    = 64,
    parameter integer SLOTS    = 64,
    parameter integer CTX_W    = $clog2(CONTEXTS),
    parameter integer TASK_W   = $clog2(TASKS),
    parameter integer SLOT_W   = $clog2(SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire [`HIC_PAGE_W-1:0] cfg_mgd_base,

    // free slot
    output wire              any_free,
    output wire [SLOT_W-1:0] free_slot,
    output wire [  SLOT_W:0] free_count,

    // slot allocation
    input wire                           alloc,
    input wire [             TASK_W-1:0] alloc_task,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] alloc_line,
    input wire                           alloc_rd_done,
    input wire                           alloc_zero,
    input wire                           alloc_claimed,
    input wire                           alloc_demote,

    // line writes into the buffer
    input wire                   buf_wen,
    input wire [     SLOT_W-1:0] buf_waddr,
    input wire [`HIC_DATA_W-1:0] buf_wdata,

    // address generator stage 1
    input  wire                   ag_valid,
    input  wire [     SLOT_W-1:0] ag_slot,
    input  wire [`HIC_LINE_W-1:0] ag_src_addr,
    input  wire [`HIC_LINE_W-1:0] ag_dst_addr,
    input  wire                   ag_src_far,
    input  wire                   ag_dst_far,
    input  wire                   dq_push,
    input  wire                   cq_push,
    input  wire                   kq_push,
    input  wire                   yq_push,
    output wire                   dq_full,
    output wire                   cq_full,
    output wire                   yq_full,
    output wire                   kq_full,

    // read returns and read retries
    input  wire                   ret_valid,
    input  wire [     SLOT_W-1:0] ret_slot,
    input  wire                   ret_error,
    output wire                   ret_retry,
    output wire                   ret_fail,
    output wire [     TASK_W-1:0] ret_task,
    input  wire                   retry_read,
    input  wire [     SLOT_W-1:0] retry_slot,
    output wire                   retry_far,
    output wire [`HIC_LINE_W-1:0] retry_addr,

    // decompressed lines waiting for their claim
    input  wire                           kq_pop,
    output wire                           kq_empty,
    output wire                           kq_none,
    output wire [             SLOT_W-1:0] kq_head,
    output wire [              CTX_W-1:0] kq_task,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] kq_line,

    // claim results of lines in a slot
    input wire              cr_go_slot,
    input wire              cr_nogo_slot,
    input wire [SLOT_W-1:0] cr_slot,

    // compressor output lines
    input  wire                  co_take,
    output wire                  mq_full,
    output wire                  mq_drop,
    output wire [     CTX_W-1:0] mq_task,
    input  wire [           2:0] mq_chunks,
    input  wire                  mq_nospace,
    input  wire [`HIC_IDX_W-1:0] mq_chunk,

    // chunk allocation for compressor output
    output reg              ca_valid,
    input  wire             ca_ready,
    output reg  [CTX_W-1:0] ca_task,
    input  wire             cn_valid,
    output wire             ca_idle,

    // write issue
    input  wire                           wf_queue_ok,
    output wire                           wf_from_queue,
    output wire [             TASK_W-1:0] wf_task,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] wf_line,
    output wire [        `HIC_LINE_W-1:0] wf_addr,
    output wire                           wf_far,
    output wire                           wf_claimed,
    output wire                           wf_zero,
    output wire [        `HIC_DATA_W-1:0] buf_rdata,
    input  wire                           wb_final,

    // copy lines that failed
    output wire                           yq_fail,
    output wire                           yq_fail_claimed,
    output wire [             TASK_W-1:0] yq_task,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] yq_line,

    // engine feeds
    output wire                   xf_fire,
    output wire [     TASK_W-1:0] xf_task,
    output wire                   cf_fire,
    output wire [     TASK_W-1:0] cf_task,
    output wire                   xi_valid,
    input  wire                   xi_ready,
    output wire [     TASK_W-1:0] xi_job,
    output wire [`HIC_DATA_W-1:0] xi_data,
    output wire                   ci_valid,
    input  wire                   ci_ready,
    output wire [      CTX_W-1:0] ci_ctx,
    output wire [`HIC_DATA_W-1:0] ci_data,

    output wire slots_idle
);

  // ----------------------------------------------------------------------------
  // Sizes
  // ----------------------------------------------------------------------------
  localparam integer Slots = SLOTS;
  localparam integer SlotW = SLOT_W;
  localparam integer TaskW = TASK_W;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer AddrW = `HIC_LINE_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer StageDepth = 2;
  localparam integer StageCountW = $clog2(StageDepth + 1);
  localparam integer DemoteDepth = 8;

  wire [AddrW-1:0] mgd_line = {cfg_mgd_base, {LineW{1'b0}}};

  // ----------------------------------------------------------------------------
  // Slot state
  // ----------------------------------------------------------------------------
  reg  [Slots-1:0] s_busy;
  reg  [Slots-1:0] s_rd_done;
  reg  [Slots-1:0] s_failed;
  reg  [Slots-1:0] s_retried;
  reg  [Slots-1:0] s_zero;
  reg  [Slots-1:0] s_claimed;
  reg  [Slots-1:0] s_src_far;
  reg  [Slots-1:0] s_dst_far;
  reg  [Slots-1:0] s_demote;
  reg  [TaskW-1:0] s_task                                   [0:Slots-1];
  reg  [LineW-1:0] s_line                                   [0:Slots-1];

  // free slot search
  wire [Slots-1:0] one = {{(Slots - 1) {1'b0}}, 1'b1};
  wire [Slots-1:0] free_onehot;
  reg  [  SlotW:0] free_count_reg;

  hic_prio_enc #(
      .N(Slots),
      .W(SlotW)
  ) u_free_slot (
      .in   (~s_busy),
      .found(any_free),
      .index(free_slot)
  );

  assign free_onehot = any_free ? (one << free_slot) : {Slots{1'b0}};
  assign free_count  = free_count_reg;
  assign slots_idle  = !(|s_busy);

  // ----------------------------------------------------------------------------
  // Source addresses for read retries
  // ----------------------------------------------------------------------------
  // Only a retry reads a source address back, so the addresses sit in a
  // register file macro rather than in flops behind a 64-way mux.
  hic_ram_1r1w #(
      .WIDTH     (AddrW),
      .DEPTH     (Slots),
      .FLOP_LIMIT(0)
  ) u_src_addr (
      .clk  (clk),
      .wen  (ag_valid),
      .waddr(ag_slot),
      .wdata(ag_src_addr),
      .ren  (retry_read),
      .raddr(retry_slot),
      .rdata(retry_addr)
  );

  assign retry_far = s_src_far[retry_slot];


  // ----------------------------------------------------------------------------
  // Line buffer, one line per slot
  // ----------------------------------------------------------------------------
  reg             buf_ren;
  reg [SlotW-1:0] buf_raddr;

  hic_ram_1r1w #(
      .WIDTH(DataW),
      .DEPTH(Slots)
  ) u_data_ram (
      .clk  (clk),
      .wen  (buf_wen),
      .waddr(buf_waddr),
      .wdata(buf_wdata),
      .ren  (buf_ren),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

  // ----------------------------------------------------------------------------
  // Order queues
  // ----------------------------------------------------------------------------
  // reads in issue order, one queue per consumer
  wire             dq_pop;
  wire [SlotW-1:0] dq_head;
  wire             dq_empty;
  wire [  SlotW:0] dq_count;
  wire             cq_pop;
  wire [SlotW-1:0] cq_head;
  wire             cq_empty;
  wire [  SlotW:0] cq_count;
  wire             yq_pop;
  wire [SlotW-1:0] yq_head;
  wire             yq_empty;
  wire [  SlotW:0] yq_count;
  wire [  SlotW:0] kq_count;

  hic_fifo_ram #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_decomp_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dq_push),
      .push_data(ag_slot),
      .full     (dq_full),
      .pop      (dq_pop),
      .pop_data (dq_head),
      .empty    (dq_empty),
      .count    (dq_count)
  );

  hic_fifo_ram #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_comp_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cq_push),
      .push_data(ag_slot),
      .full     (cq_full),
      .pop      (cq_pop),
      .pop_data (cq_head),
      .empty    (cq_empty),
      .count    (cq_count)
  );

  hic_fifo_ram #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_copy_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (yq_push),
      .push_data(ag_slot),
      .full     (yq_full),
      .pop      (yq_pop),
      .pop_data (yq_head),
      .empty    (yq_empty),
      .count    (yq_count)
  );

  // decompressed lines waiting for their claim
  hic_fifo_ram #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_claim_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (kq_push),
      .push_data(ag_slot),
      .full     (kq_full),
      .pop      (kq_pop),
      .pop_data (kq_head),
      .empty    (kq_empty),
      .count    (kq_count)
  );

  assign kq_none = (kq_count == {(SlotW + 1) {1'b0}});
  assign kq_task = s_task[kq_head][CTX_W-1:0];
  assign kq_line = s_line[kq_head];

  // compressor output lines waiting for a chunk
  wire             mq_pop;
  wire [SlotW-1:0] mq_head;
  wire             mq_empty;
  wire [      3:0] mq_count;

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(DemoteDepth)
  ) u_demote_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (co_take),
      .push_data(free_slot),
      .full     (mq_full),
      .pop      (mq_pop),
      .pop_data (mq_head),
      .empty    (mq_empty),
      .count    (mq_count)
  );

  // slots ready to be written
  wire             wq_push;
  wire [SlotW-1:0] wq_push_slot;
  wire [SlotW-1:0] wq_head;
  wire             wq_empty;
  wire             wq_full;
  wire [  SlotW:0] wq_count;

  hic_fifo_ram #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_push),
      .push_data(wq_push_slot),
      .full     (wq_full),
      .pop      (wf_from_queue),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .count    (wq_count)
  );

  // ----------------------------------------------------------------------------
  // Read returns
  // ----------------------------------------------------------------------------
  assign ret_retry = ret_error && !s_retried[ret_slot];
  assign ret_fail  = ret_error && s_retried[ret_slot];
  assign ret_task  = s_task[ret_slot];

  // ----------------------------------------------------------------------------
  // Copy order: reads that become writes
  // ----------------------------------------------------------------------------
  wire yq_head_ready = !yq_empty && s_rd_done[yq_head];
  wire yq_head_failed = s_failed[yq_head];
  wire mq_head_write;

  wire yq_to_write = yq_head_ready && !yq_head_failed && !cr_go_slot && !mq_head_write && !wq_full;
  wire yq_to_fail = yq_head_ready && yq_head_failed && !wb_final;
  assign yq_pop          = yq_to_write || yq_to_fail;
  assign yq_fail         = yq_to_fail;
  assign yq_fail_claimed = s_claimed[yq_head];
  assign yq_task         = s_task[yq_head];
  assign yq_line         = s_line[yq_head];

  // ----------------------------------------------------------------------------
  // Compressor output: chunk per eight lines
  // ----------------------------------------------------------------------------
  wire [LineW-1:0] mq_line = s_line[mq_head];
  wire mq_need_chunk = (mq_line[LineW-1:3] >= mq_chunks);
  reg ca_wait_reg;

  assign mq_task = s_task[mq_head][CTX_W-1:0];
  assign mq_drop = !mq_empty && mq_nospace;
  assign mq_head_write = !mq_empty && !mq_drop && !mq_need_chunk && !cr_go_slot && !wq_full;
  assign mq_pop = mq_drop || mq_head_write;

  wire ca_start = !mq_empty && !mq_drop && mq_need_chunk && !ca_valid && !ca_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_valid    <= 1'b0;
      ca_task     <= {CTX_W{1'b0}};
      ca_wait_reg <= 1'b0;
    end else begin
      if (ca_start) begin
        ca_valid <= 1'b1;
        ca_task  <= mq_task;
      end else if (ca_ready) begin
        ca_valid <= 1'b0;
      end
      if (ca_valid && ca_ready) begin
        ca_wait_reg <= 1'b1;
      end else if (cn_valid) begin
        ca_wait_reg <= 1'b0;
      end
    end
  end

  assign ca_idle = !ca_valid && !ca_wait_reg;

  // ----------------------------------------------------------------------------
  // Write queue
  // ----------------------------------------------------------------------------
  assign wq_push = cr_go_slot || mq_head_write || yq_to_write;
  assign wq_push_slot = cr_go_slot ? cr_slot : mq_head_write ? mq_head : yq_head;

  // ----------------------------------------------------------------------------
  // Destination addresses
  // ----------------------------------------------------------------------------
  // The address generator writes the destination of every line it starts,
  // and the chunk step writes that of a compressor output line, so each has
  // its own register file and a slot flag picks between them. Both are read
  // when the write takes its tag, and the address arrives with the line.
  wire [AddrW-1:0] dst_rdata;
  wire [AddrW-1:0] demote_rdata;
  reg              wf_demote_reg;

  hic_ram_1r1w #(
      .WIDTH     (AddrW),
      .DEPTH     (Slots),
      .FLOP_LIMIT(0)
  ) u_dst_addr (
      .clk  (clk),
      .wen  (ag_valid),
      .waddr(ag_slot),
      .wdata(ag_dst_addr),
      .ren  (wf_from_queue),
      .raddr(wq_head),
      .rdata(dst_rdata)
  );

  hic_ram_1r1w #(
      .WIDTH     (AddrW),
      .DEPTH     (Slots),
      .FLOP_LIMIT(0)
  ) u_demote_addr (
      .clk  (clk),
      .wen  (mq_head_write),
      .waddr(mq_head),
      .wdata(mgd_line + {3'b000, mq_chunk, mq_line[2:0]}),
      .ren  (wf_from_queue),
      .raddr(wq_head),
      .rdata(demote_rdata)
  );

  assign wf_addr = wf_demote_reg ? demote_rdata : dst_rdata;

  // ----------------------------------------------------------------------------
  // Engine feeds from the buffer read port
  // ----------------------------------------------------------------------------
  // The read port serves writes first, then the decompressor, then the
  // compressor.
  localparam integer DecompW = TaskW + DataW;
  localparam integer CompW = CTX_W + DataW;
  wire xs_full;
  wire xs_empty;
  wire [StageCountW-1:0] xs_count;
  wire [DecompW-1:0] xs_head;
  wire cs_full;
  wire cs_empty;
  wire [StageCountW-1:0] cs_count;
  wire [CompW-1:0] cs_head;

  reg wf_take_reg;
  reg [SlotW-1:0] wf_slot_reg;
  reg xf_valid_reg;
  reg [TaskW-1:0] xf_task_reg;
  reg cf_valid_reg;
  reg [CTX_W-1:0] cf_ctx_reg;

  wire xs_room = ({1'b0, xs_count} + {{StageCountW{1'b0}}, xf_valid_reg}) < StageDepth[StageCountW:0];
  wire cs_room = ({1'b0, cs_count} + {{StageCountW{1'b0}}, cf_valid_reg}) < StageDepth[StageCountW:0];
  wire dq_head_ready = !dq_empty && s_rd_done[dq_head];
  wire cq_head_ready = !cq_empty && s_rd_done[cq_head];

  assign wf_from_queue = wf_queue_ok && !wq_empty;
  assign xf_fire = xs_room && dq_head_ready && !wf_from_queue;
  assign cf_fire = cs_room && cq_head_ready && !wf_from_queue && !xf_fire;
  assign dq_pop = xf_fire;
  assign cq_pop = cf_fire;
  assign xf_task = s_task[dq_head];
  assign cf_task = s_task[cq_head];

  always @(*) begin
    buf_ren   = wf_from_queue || xf_fire || cf_fire;
    buf_raddr = wf_from_queue ? wq_head : xf_fire ? dq_head : cq_head;
  end

  // The write takes the slot's fields with its tag. The slot is freed a cycle
  // later, when its data leaves the buffer.
  assign wf_task    = s_task[wq_head];
  assign wf_line    = s_line[wq_head];
  assign wf_far     = s_dst_far[wq_head];
  assign wf_claimed = s_claimed[wq_head];
  assign wf_zero    = s_zero[wq_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      wf_take_reg <= 1'b0;
      xf_valid_reg <= 1'b0;
      cf_valid_reg <= 1'b0;
      wf_slot_reg <= {SlotW{1'b0}};
      wf_demote_reg <= 1'b0;
      xf_task_reg <= {TaskW{1'b0}};
      cf_ctx_reg <= {CTX_W{1'b0}};
    end else begin
      wf_take_reg  <= wf_from_queue;
      xf_valid_reg <= xf_fire;
      cf_valid_reg <= cf_fire;
      if (wf_from_queue) begin
        wf_slot_reg   <= wq_head;
        wf_demote_reg <= s_demote[wq_head];
      end
      if (xf_fire) begin
        xf_task_reg <= xf_task;
      end
      if (cf_fire) begin
        cf_ctx_reg <= cf_task[CTX_W-1:0];
      end
    end
  end

  hic_fifo #(
      .WIDTH(DecompW),
      .DEPTH(StageDepth)
  ) u_decomp_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (xf_valid_reg),
      .push_data({xf_task_reg, buf_rdata}),
      .full     (xs_full),
      .pop      (xi_valid && xi_ready),
      .pop_data (xs_head),
      .empty    (xs_empty),
      .count    (xs_count)
  );

  hic_fifo #(
      .WIDTH(CompW),
      .DEPTH(StageDepth)
  ) u_comp_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cf_valid_reg),
      .push_data({cf_ctx_reg, buf_rdata}),
      .full     (cs_full),
      .pop      (ci_valid && ci_ready),
      .pop_data (cs_head),
      .empty    (cs_empty),
      .count    (cs_count)
  );

  assign xi_valid = !xs_empty;
  assign xi_job   = xs_head[DecompW-1-:TaskW];
  assign xi_data  = xs_head[DataW-1:0];
  assign ci_valid = !cs_empty;
  assign ci_ctx   = cs_head[CompW-1-:CTX_W];
  assign ci_data  = cs_head[DataW-1:0];

  // ----------------------------------------------------------------------------
  // Slot state update
  // ----------------------------------------------------------------------------
  wire [Slots-1:0] slot_alloc = alloc ? free_onehot : {Slots{1'b0}};
  wire [Slots-1:0] free_write = wf_take_reg ? (one << wf_slot_reg) : {Slots{1'b0}};
  wire [Slots-1:0] free_nogo = cr_nogo_slot ? (one << cr_slot) : {Slots{1'b0}};
  wire [Slots-1:0] free_decomp = xf_fire ? (one << dq_head) : {Slots{1'b0}};
  wire [Slots-1:0] free_comp = cf_fire ? (one << cq_head) : {Slots{1'b0}};
  wire [Slots-1:0] free_copy = yq_to_fail ? (one << yq_head) : {Slots{1'b0}};
  wire [Slots-1:0] free_drop = mq_drop ? (one << mq_head) : {Slots{1'b0}};
  wire [Slots-1:0] slot_free = free_write | free_nogo | free_decomp | free_comp | free_copy |
      free_drop;

  // Every free event names a different busy slot, so the running count moves
  // by the number of events.
  wire [2:0] freed = {2'b00, wf_take_reg} + {2'b00, cr_nogo_slot} + {2'b00, xf_fire} +
      {2'b00, cf_fire} + {2'b00, yq_to_fail} + {2'b00, mq_drop};
  // The allocation comes late, from the decompressor output's task lookup,
  // so both sums are formed and it selects one with an AND-OR, which keeps
  // Yosys from sharing the adders ahead of it.
  wire [SlotW:0] count_kept = free_count_reg + {{(SlotW - 2) {1'b0}}, freed};
  wire [SlotW:0] count_taken = count_kept - {{SlotW{1'b0}}, 1'b1};
  wire [SlotW:0] free_count_next = ({(SlotW + 1) {alloc}} & count_taken) |
      ({(SlotW + 1) {!alloc}} & count_kept);

  // A slot is allocated and freed in the same cycle only when the free one is
  // the registered copy of a different slot.
  always @(posedge clk) begin : b_slots
    integer i;
    if (!rst_n) begin
      s_busy         <= {Slots{1'b0}};
      s_rd_done      <= {Slots{1'b0}};
      s_failed       <= {Slots{1'b0}};
      s_retried      <= {Slots{1'b0}};
      s_zero         <= {Slots{1'b0}};
      s_claimed      <= {Slots{1'b0}};
      s_src_far      <= {Slots{1'b0}};
      s_dst_far      <= {Slots{1'b0}};
      s_demote       <= {Slots{1'b0}};
      free_count_reg <= Slots[SlotW:0];
    end else begin
      s_busy         <= (s_busy & ~slot_free) | slot_alloc;
      free_count_reg <= free_count_next;
      for (i = 0; i < Slots; i = i + 1) begin
        if (slot_alloc[i]) begin
          s_rd_done[i] <= alloc_rd_done;
          s_failed[i]  <= 1'b0;
          s_retried[i] <= 1'b0;
          s_zero[i]    <= alloc_zero;
          s_claimed[i] <= alloc_claimed;
          s_demote[i]  <= alloc_demote;
          s_src_far[i] <= 1'b0;
          s_dst_far[i] <= 1'b0;
        end else begin
          if (ret_valid && (ret_slot == i[SlotW-1:0])) begin
            s_rd_done[i] <= !ret_retry;
            s_failed[i]  <= ret_fail;
            s_retried[i] <= 1'b1;
          end
          if (ag_valid && (ag_slot == i[SlotW-1:0])) begin
            s_src_far[i] <= ag_src_far;
            s_dst_far[i] <= ag_dst_far;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : b_slot_fields
    integer i;
    for (i = 0; i < Slots; i = i + 1) begin
      if (slot_alloc[i]) begin
        s_task[i] <= alloc_task;
        s_line[i] <= alloc_line;
      end
    end
  end

endmodule
