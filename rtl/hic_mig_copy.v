// ============================================================================
// hic_mig_copy.v : migration slots, line copier and engine feeds
// ============================================================================

`include "hic_defs.vh"

module hic_mig_copy #(
    parameter integer FAR_EN     = 0,
    parameter integer ERR_DROP_W = 3,
    parameter integer CONTEXTS   = `HIC_LK_ENTRIES,
    parameter integer TASKS      = 64,
    parameter integer SLOTS      = 64,
    parameter integer DJ_JOBS    = 32,
    parameter integer CTX_W      = $clog2(CONTEXTS),
    parameter integer TASK_W     = $clog2(TASKS)
) (
    input wire clk,
    input wire rst_n,

    input wire [`HIC_PAGE_W-1:0] cfg_mgd_base,

    // task start and end
    input  wire                               ts_valid,
    output wire                               ts_ready,
    input  wire [                 TASK_W-1:0] ts_task,
    input  wire [                        2:0] ts_mode,
    input  wire [                        6:0] ts_lines,
    input  wire [       `HIC_BLOCK_LEN_W-1:0] ts_length,
    input  wire [`HIC_E_SLOTS*`HIC_IDX_W-1:0] ts_src,
    input  wire [`HIC_E_SLOTS*`HIC_IDX_W-1:0] ts_dst,
    input  wire [            `HIC_PAGE_W-1:0] ts_page,
    input  wire                               ts_src_chunks,
    input  wire                               ts_dst_chunks,
    input  wire                               ts_src_far,
    input  wire                               ts_dst_far,
    input  wire                               ts_redo,
    input  wire                               ts_demand,
    input  wire [               CONTEXTS-1:0] ctx_waited,
    input  wire                               ts_trig,
    input  wire [             `HIC_TAG_W-1:0] ts_tag,
    input  wire [    `HIC_LINE_IN_PAGE_W-1:0] ts_line,
    output reg                                td_valid,
    output reg  [                 TASK_W-1:0] td_task,
    output reg  [                        2:0] td_status,
    output reg  [              `HIC_CS_W-1:0] td_cs_status,
    output reg  [       `HIC_BLOCK_LEN_W-1:0] td_cs_length,
    output wire [                DJ_JOBS-1:0] task_bad,

    // chunk allocation for compressor output
    output reg                   ca_valid,
    input  wire                  ca_ready,
    output reg  [     CTX_W-1:0] ca_task,
    input  wire                  cn_valid,
    input  wire                  cn_ok,
    input  wire [`HIC_IDX_W-1:0] cn_index,

    // migration class
    output wire                   gr_valid,
    input  wire                   gr_ready,
    output wire [`HIC_LINE_W-1:0] gr_addr,
    output wire [`HIC_SLOT_W-1:0] gr_slot,
    input  wire                   grr_valid,
    input  wire [`HIC_SLOT_W-1:0] grr_slot,
    input  wire [`HIC_DATA_W-1:0] grr_data,
    input  wire [            1:0] grr_resp,
    output wire                   gw_valid,
    input  wire                   gw_ready,
    output wire [`HIC_LINE_W-1:0] gw_addr,
    output wire [`HIC_SLOT_W-1:0] gw_slot,
    output wire [`HIC_DATA_W-1:0] gw_data,
    output wire [`HIC_STRB_W-1:0] gw_strb,
    input  wire                   gbr_valid,
    input  wire [`HIC_SLOT_W-1:0] gbr_slot,
    input  wire [            1:0] gbr_resp,

    // far-tier line port
    output wire                   fq_valid,
    input  wire                   fq_ready,
    output wire                   fq_write,
    output wire [`HIC_LINE_W-1:0] fq_addr,
    output wire [`HIC_SLOT_W-1:0] fq_slot,
    output wire [`HIC_DATA_W-1:0] fq_data,
    input  wire                   fqr_valid,
    output wire                   fqr_ready,
    input  wire [`HIC_SLOT_W-1:0] fqr_slot,
    input  wire [`HIC_DATA_W-1:0] fqr_data,
    input  wire [            1:0] fqr_resp,
    input  wire                   fqb_valid,
    input  wire [`HIC_SLOT_W-1:0] fqb_slot,
    input  wire [            1:0] fqb_resp,

    // compressor
    output wire                        cj_valid,
    input  wire                        cj_ready,
    output wire [           CTX_W-1:0] cj_ctx,
    output wire                        ci_valid,
    input  wire                        ci_ready,
    output wire [           CTX_W-1:0] ci_ctx,
    output wire [     `HIC_DATA_W-1:0] ci_data,
    input  wire                        co_valid,
    output wire                        co_ready,
    input  wire [           CTX_W-1:0] co_ctx,
    input  wire [                 5:0] co_index,
    input  wire [     `HIC_DATA_W-1:0] co_data,
    input  wire                        cs_valid,
    input  wire [           CTX_W-1:0] cs_ctx,
    input  wire [       `HIC_CS_W-1:0] cs_status,
    input  wire [`HIC_BLOCK_LEN_W-1:0] cs_length,
    output wire                        cx_valid,
    output wire [           CTX_W-1:0] cx_ctx,

    // decompressor
    output wire                           xj_valid,
    input  wire                           xj_ready,
    output wire [             TASK_W-1:0] xj_job,
    output wire [   `HIC_BLOCK_LEN_W-1:0] xj_length,
    output wire                           xj_demand,
    input  wire                           xj_spare,
    output wire [              TASKS-1:0] xj_urgent,
    output wire                           xi_valid,
    input  wire                           xi_ready,
    output wire [             TASK_W-1:0] xi_job,
    output wire [        `HIC_DATA_W-1:0] xi_data,
    input  wire                           xo_valid,
    output wire                           xo_ready,
    input  wire [             TASK_W-1:0] xo_job,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] xo_line,
    input  wire [        `HIC_DATA_W-1:0] xo_data,
    input  wire                           xs_valid,
    input  wire [             TASK_W-1:0] xs_job,
    input  wire                           xs_ok,
    input  wire [         `HIC_MAL_W-1:0] xs_reason,

    // line claims
    output reg                            lc_valid,
    input  wire                           lc_ready,
    output reg  [              CTX_W-1:0] lc_ctx,
    output reg  [`HIC_LINE_IN_PAGE_W-1:0] lc_line,
    output reg                            lc_redo,
    input  wire                           lcr_valid,
    input  wire [              CTX_W-1:0] lcr_ctx,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] lcr_line,
    input  wire                           lcr_go,
    output reg                            ld_valid,
    output reg  [              CTX_W-1:0] ld_ctx,
    output reg  [`HIC_LINE_IN_PAGE_W-1:0] ld_line,
    output reg                            ld_ok,

    // forwarded trigger lines
    output wire                   pf_valid,
    input  wire                   pf_ready,
    output wire [ `HIC_TAG_W-1:0] pf_tag,
    output wire [`HIC_DATA_W-1:0] pf_data,
    output wire [            1:0] pf_resp,

    // error lane
    output reg                  err_valid,
    output reg [`HIC_ERR_W-1:0] err_rec,
    output reg [ERR_DROP_W-1:0] err_drop,

    output wire copy_idle
);

  // ----------------------------------------------------------------------------
  // Sizes and codes
  // ----------------------------------------------------------------------------
  localparam integer Tasks = TASKS;
  localparam integer Slots = SLOTS;
  localparam integer SlotW = $clog2(SLOTS);
  localparam integer TaskW = TASK_W;
  localparam integer PadW = TASK_W - CTX_W;
  localparam integer JobFirst = TASKS / 2;
  localparam integer IdPadW = `HIC_SLOT_W - SlotW;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer AddrW = `HIC_LINE_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer IdxW = `HIC_IDX_W;
  localparam integer ListW = `HIC_E_SLOTS * `HIC_IDX_W;
  localparam integer PendW = 8;
  localparam integer ReadReserve = 18;
  localparam integer ReadQueueDepth = 8;
  localparam integer ClaimDepth = 16;
  localparam [4:0] ReadLimit = 5'd7;
  localparam [5:0] ClaimLimit = 6'd15;

  localparam [2:0] ModePromote = 3'd0;
  localparam [2:0] ModeZero = 3'd1;
  localparam [2:0] ModeDemote = 3'd2;
  localparam [2:0] ModeCopy = 3'd3;
  localparam [2:0] ModeMove = 3'd4;
  localparam [2:0] ModeRead = 3'd5;
  localparam [2:0] ModeCancel = 3'd6;

  localparam [2:0] StatusOk = 3'd0;
  localparam [2:0] StatusReadError = 3'd1;
  localparam [2:0] StatusWriteError = 3'd2;
  localparam [2:0] StatusMalformed = 3'd3;
  localparam [2:0] StatusNoSpace = 3'd4;
  localparam [2:0] StatusCancelled = 3'd5;

  // address generator operations
  localparam [1:0] OpRead = 2'd0;
  localparam [1:0] OpDecompressed = 2'd1;
  localparam [1:0] OpClaimed = 2'd2;

  // consumers of a read
  localparam [1:0] UseDecomp = 2'd0;
  localparam [1:0] UseComp = 2'd1;
  localparam [1:0] UseCopy = 2'd2;

  wire [           AddrW-1:0] mgd_line = {cfg_mgd_base, {LineW{1'b0}}};

  // ----------------------------------------------------------------------------
  // Task state
  // ----------------------------------------------------------------------------
  reg  [           Tasks-1:0] t_active;
  reg  [                 2:0] t_mode                                   [0:Tasks-1];
  reg  [                 6:0] t_lines                                  [0:Tasks-1];
  reg  [                 6:0] t_rd_next                                [0:Tasks-1];
  reg  [                 6:0] t_claim_next                             [0:Tasks-1];
  reg  [                 6:0] t_out_count                              [0:Tasks-1];
  reg  [                 6:0] t_skip                                   [0:Tasks-1];
  reg  [           PendW-1:0] t_pending                                [0:Tasks-1];
  reg  [`HIC_BLOCK_LEN_W-1:0] t_length                                 [0:Tasks-1];
  reg  [           Tasks-1:0] t_rd_en;
  reg  [           Tasks-1:0] t_job_pend;
  reg  [           Tasks-1:0] t_job_done;
  reg  [           Tasks-1:0] t_demand;
  reg  [           Tasks-1:0] t_redo;
  reg  [           Tasks-1:0] t_src_chunks;
  reg  [           Tasks-1:0] t_dst_chunks;
  reg  [           Tasks-1:0] t_src_far;
  reg  [           Tasks-1:0] t_dst_far;
  reg  [           Tasks-1:0] t_mal_retry;
  reg  [           Tasks-1:0] t_malformed;
  reg  [           Tasks-1:0] t_bad;
  reg  [           Tasks-1:0] t_werr;
  reg  [           Tasks-1:0] t_nospace;
  reg  [           Tasks-1:0] t_cancel;
  reg  [           Tasks-1:0] t_trig;
  reg  [      `HIC_TAG_W-1:0] t_trig_tag                               [0:Tasks-1];
  reg  [           LineW-1:0] t_trig_line                              [0:Tasks-1];
  reg  [       `HIC_CS_W-1:0] t_cs_status                              [0:Tasks-1];
  reg  [                 2:0] t_chunks                                 [0:Tasks-1];
  reg  [            IdxW-1:0] t_cur_chunk                              [0:Tasks-1];

  assign task_bad = t_bad[JobFirst+:DJ_JOBS];

  // Urgent work: demand promotes, decompress-only jobs and every migration
  // that host requests are held on right now. The rest is background work.
  // The held contexts only order the picks, so they are registered here to
  // keep the lock unit's output off the read, claim and job picks.
  reg [CONTEXTS-1:0] waited_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      waited_reg <= {CONTEXTS{1'b0}};
    end else begin
      waited_reg <= ctx_waited;
    end
  end

  wire [Tasks-1:0] t_urgent = t_demand | {{(Tasks - CONTEXTS) {1'b0}}, waited_reg};

  // ----------------------------------------------------------------------------
  // Slot state
  // ----------------------------------------------------------------------------
  reg [Slots-1:0] s_busy;
  reg [Slots-1:0] s_rd_done;
  reg [Slots-1:0] s_failed;
  reg [Slots-1:0] s_retried;
  reg [Slots-1:0] s_zero;
  reg [Slots-1:0] s_claimed;
  reg [Slots-1:0] s_src_far;
  reg [Slots-1:0] s_dst_far;
  reg [TaskW-1:0] s_task[0:Slots-1];
  reg [LineW-1:0] s_line[0:Slots-1];
  reg [AddrW-1:0] s_src_addr[0:Slots-1];
  reg [AddrW-1:0] s_dst_addr[0:Slots-1];

  // free slot search and free count
  wire [Slots-1:0] free_prefix;
  wire [Slots-1:0] free_onehot;
  reg [SlotW-1:0] free_slot;
  reg [SlotW:0] free_count_reg;
  reg [SlotW:0] free_count;

  hic_prefix_or #(
      .N(Slots)
  ) u_free_prefix (
      .in (~s_busy),
      .out(free_prefix)
  );

  assign free_onehot = free_prefix & ~(free_prefix << 1);

  always @(*) begin : b_free_slot
    integer i;
    free_slot  = {SlotW{1'b0}};
    free_count = {(SlotW + 1) {1'b0}};
    for (i = 0; i < Slots; i = i + 1) begin
      if (free_onehot[i]) begin
        free_slot = i[SlotW-1:0];
      end
      free_count = free_count + {{SlotW{1'b0}}, ~s_busy[i]};
    end
  end

  wire             any_free = |(~s_busy);
  wire             read_room = (free_count_reg > ReadReserve[SlotW:0]);

  // ----------------------------------------------------------------------------
  // Write tags
  // ----------------------------------------------------------------------------
  // A line leaves its slot when its write is issued. The write keeps a tag,
  // the downstream ID of the write, with a copy of its data for the one
  // retry, so the slot is not held for the DRAM write latency.
  reg  [Slots-1:0] wt_busy;
  reg  [Slots-1:0] wt_retried;
  reg  [Slots-1:0] wt_claimed;
  reg  [Slots-1:0] wt_far;
  reg  [TaskW-1:0] wt_task                                             [0:Slots-1];
  reg  [LineW-1:0] wt_line                                             [0:Slots-1];
  reg  [AddrW-1:0] wt_addr                                             [0:Slots-1];

  wire [Slots-1:0] tag_prefix;
  wire [Slots-1:0] tag_onehot;
  reg  [SlotW-1:0] free_tag;

  hic_prefix_or #(
      .N(Slots)
  ) u_tag_prefix (
      .in (~wt_busy),
      .out(tag_prefix)
  );

  assign tag_onehot = tag_prefix & ~(tag_prefix << 1);

  always @(*) begin : b_free_tag
    integer i;
    free_tag = {SlotW{1'b0}};
    for (i = 0; i < Slots; i = i + 1) begin
      if (tag_onehot[i]) begin
        free_tag = i[SlotW-1:0];
      end
    end
  end

  wire             any_tag = |(~wt_busy);

  // ----------------------------------------------------------------------------
  // Task RAMs: source and destination lists, page
  // ----------------------------------------------------------------------------
  wire             ts_fire = ts_valid && ts_ready;
  wire             ts_start = ts_fire && (ts_mode != ModeCancel);
  wire             ts_cancel = ts_fire && (ts_mode == ModeCancel);
  wire             ag_fire;
  wire [TaskW-1:0] ag_task;
  wire [ListW-1:0] src_list;
  wire [ListW-1:0] dst_list;

  assign ts_ready = 1'b1;

  hic_ram_1r1w #(
      .WIDTH(ListW),
      .DEPTH(Tasks)
  ) u_src_ram (
      .clk  (clk),
      .wen  (ts_start),
      .waddr(ts_task),
      .wdata(ts_src),
      .ren  (ag_fire),
      .raddr(ag_task),
      .rdata(src_list)
  );

  hic_ram_1r1w #(
      .WIDTH(ListW),
      .DEPTH(Tasks)
  ) u_dst_ram (
      .clk  (clk),
      .wen  (ts_start),
      .waddr(ts_task),
      .wdata(ts_dst),
      .ren  (ag_fire),
      .raddr(ag_task),
      .rdata(dst_list)
  );

  // ----------------------------------------------------------------------------
  // Queues
  // ----------------------------------------------------------------------------
  // Reads to the master ports and to the far port queue apart, so a read
  // that one port holds back never stalls a read for the other: {slot, address}
  localparam integer ReadReqW = SlotW + AddrW;
  wire                read_push;
  wire                read_push_far;
  wire [ReadReqW-1:0] read_push_data;
  wire                rq_full;
  wire                rq_pop;
  wire [ReadReqW-1:0] rq_head;
  wire                rq_empty;
  wire [         3:0] rq_count;
  wire                frq_full;
  wire                frq_pop;
  wire [ReadReqW-1:0] frq_head;
  wire                frq_empty;
  wire [         3:0] frq_count;

  hic_fifo #(
      .WIDTH(ReadReqW),
      .DEPTH(ReadQueueDepth)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_push && !read_push_far),
      .push_data(read_push_data),
      .full     (rq_full),
      .pop      (rq_pop),
      .pop_data (rq_head),
      .empty    (rq_empty),
      .count    (rq_count)
  );

  hic_fifo #(
      .WIDTH(ReadReqW),
      .DEPTH(ReadQueueDepth)
  ) u_far_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_push && read_push_far),
      .push_data(read_push_data),
      .full     (frq_full),
      .pop      (frq_pop),
      .pop_data (frq_head),
      .empty    (frq_empty),
      .count    (frq_count)
  );

  // retries of failed reads and writes
  wire             rr_push;
  wire [SlotW-1:0] rr_push_slot;
  wire             rr_pop;
  wire [SlotW-1:0] rr_head;
  wire             rr_empty;
  wire             rr_full;
  wire [  SlotW:0] rr_count;

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_read_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rr_push),
      .push_data(rr_push_slot),
      .full     (rr_full),
      .pop      (rr_pop),
      .pop_data (rr_head),
      .empty    (rr_empty),
      .count    (rr_count)
  );

  wire             wr_push;
  wire [SlotW-1:0] wr_push_slot;
  wire             wr_pop;
  wire [SlotW-1:0] wr_head;
  wire             wr_empty;
  wire             wr_full;
  wire [  SlotW:0] wr_count;

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_write_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wr_push),
      .push_data(wr_push_slot),
      .full     (wr_full),
      .pop      (wr_pop),
      .pop_data (wr_head),
      .empty    (wr_empty),
      .count    (wr_count)
  );

  // slots ready to be written
  wire             wq_push;
  wire [SlotW-1:0] wq_push_slot;
  wire             wq_pop;
  wire [SlotW-1:0] wq_head;
  wire             wq_empty;
  wire             wq_full;
  wire [  SlotW:0] wq_count;

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wq_push),
      .push_data(wq_push_slot),
      .full     (wq_full),
      .pop      (wq_pop),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .count    (wq_count)
  );

  // reads in issue order, one queue per consumer
  wire             dq_push;
  wire             dq_pop;
  wire [SlotW-1:0] dq_head;
  wire             dq_empty;
  wire             dq_full;
  wire [  SlotW:0] dq_count;
  wire             cq_push;
  wire             cq_pop;
  wire [SlotW-1:0] cq_head;
  wire             cq_empty;
  wire             cq_full;
  wire [  SlotW:0] cq_count;
  wire             yq_push;
  wire [SlotW-1:0] yq_push_slot;
  wire             yq_pop;
  wire [SlotW-1:0] yq_head;
  wire             yq_empty;
  wire             yq_full;
  wire [  SlotW:0] yq_count;
  reg  [SlotW-1:0] ag_slot_reg;

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_decomp_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dq_push),
      .push_data(ag_slot_reg),
      .full     (dq_full),
      .pop      (dq_pop),
      .pop_data (dq_head),
      .empty    (dq_empty),
      .count    (dq_count)
  );

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_comp_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cq_push),
      .push_data(ag_slot_reg),
      .full     (cq_full),
      .pop      (cq_pop),
      .pop_data (cq_head),
      .empty    (cq_empty),
      .count    (cq_count)
  );

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_copy_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (yq_push),
      .push_data(yq_push_slot),
      .full     (yq_full),
      .pop      (yq_pop),
      .pop_data (yq_head),
      .empty    (yq_empty),
      .count    (yq_count)
  );

  // decompressed lines waiting for their claim
  wire             kq_push;
  wire             kq_pop;
  wire [SlotW-1:0] kq_head;
  wire             kq_empty;
  wire             kq_full;
  wire [  SlotW:0] kq_count;

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_claim_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (kq_push),
      .push_data(ag_slot_reg),
      .full     (kq_full),
      .pop      (kq_pop),
      .pop_data (kq_head),
      .empty    (kq_empty),
      .count    (kq_count)
  );

  // claims in issue order: {has slot, slot}
  localparam integer ClaimW = 1 + SlotW;
  wire              co_push;
  wire [ClaimW-1:0] co_push_data;
  wire              co_pop;
  wire [ClaimW-1:0] co_head;
  wire              co_empty;
  wire              co_full;
  wire [       4:0] co_count;

  hic_fifo #(
      .WIDTH(ClaimW),
      .DEPTH(ClaimDepth)
  ) u_claim_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (co_push),
      .push_data(co_push_data),
      .full     (co_full),
      .pop      (co_pop),
      .pop_data (co_head),
      .empty    (co_empty),
      .count    (co_count)
  );

  // claimed lines to fetch or zero-fill: {task, line}
  localparam integer GoW = CTX_W + LineW;
  wire           go_push;
  wire [GoW-1:0] go_push_data;
  wire           go_pop;
  wire [GoW-1:0] go_head;
  wire           go_empty;
  wire           go_full;
  wire [    4:0] go_count;

  hic_fifo #(
      .WIDTH(GoW),
      .DEPTH(ClaimDepth)
  ) u_go_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (go_push),
      .push_data(go_push_data),
      .full     (go_full),
      .pop      (go_pop),
      .pop_data (go_head),
      .empty    (go_empty),
      .count    (go_count)
  );

  // compressor output lines waiting for a chunk
  wire             mq_push;
  wire             mq_pop;
  wire [SlotW-1:0] mq_head;
  wire             mq_empty;
  wire             mq_full;
  wire [      3:0] mq_count;

  hic_fifo #(
      .WIDTH(SlotW),
      .DEPTH(8)
  ) u_demote_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mq_push),
      .push_data(free_slot),
      .full     (mq_full),
      .pop      (mq_pop),
      .pop_data (mq_head),
      .empty    (mq_empty),
      .count    (mq_count)
  );

  // ----------------------------------------------------------------------------
  // Data buffer, one line per slot
  // ----------------------------------------------------------------------------
  reg              buf_wen;
  reg  [SlotW-1:0] buf_waddr;
  reg  [DataW-1:0] buf_wdata;
  reg              buf_ren;
  reg  [SlotW-1:0] buf_raddr;
  wire [DataW-1:0] buf_rdata;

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

  // write port: read returns first, then far returns, then engine outputs
  wire fqr_take = (FAR_EN != 0) && fqr_valid && !grr_valid;
  wire xo_task_live = t_active[xo_job] && (t_mode[xo_job] == ModePromote);
  wire xo_drop = !xo_task_live || t_bad[xo_job] || t_werr[xo_job] ||
      ({1'b0, xo_line} < t_skip[xo_job]);
  wire xo_trig_hit = t_trig[xo_job] && (xo_line == t_trig_line[xo_job]);
  wire pf_full;
  wire xo_room = !grr_valid && !fqr_take && any_free && !kq_full && !(xo_trig_hit && pf_full);
  wire xo_take = xo_valid && !xo_drop && xo_room;
  wire co_task_live = t_active[{{PadW{1'b0}}, co_ctx}] && (t_mode[{{PadW{1'b0}}, co_ctx}] == ModeDemote) &&
      !t_nospace[{{PadW{1'b0}}, co_ctx}];
  wire co_room = !grr_valid && !fqr_take && !xo_valid && any_free && !mq_full;
  wire co_take;

  assign fqr_ready = fqr_take;
  assign xo_ready  = xo_drop || xo_room;
  assign co_ready  = !co_task_live || co_take;
  assign mq_push   = co_take;

  always @(*) begin
    buf_wen   = 1'b0;
    buf_waddr = grr_slot[SlotW-1:0];
    buf_wdata = grr_data;
    if (grr_valid) begin
      buf_wen = (grr_resp[1] == 1'b0);
    end else if (fqr_take) begin
      buf_wen   = (fqr_resp[1] == 1'b0);
      buf_waddr = fqr_slot[SlotW-1:0];
      buf_wdata = fqr_data;
    end else if (xo_take) begin
      buf_wen   = 1'b1;
      buf_waddr = free_slot;
      buf_wdata = xo_data;
    end else if (co_take) begin
      buf_wen   = 1'b1;
      buf_waddr = free_slot;
      buf_wdata = co_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Address generator, stage 0: pick the next slot user
  // ----------------------------------------------------------------------------
  // counter reads: promote and decompress-only chunk reads, demote frame reads,
  // chunk moves
  reg [Tasks-1:0] rd_want;
  always @(*) begin : b_rd_want
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      rd_want[i] = t_active[i] && t_rd_en[i] && (t_rd_next[i] < t_lines[i]) &&
          (t_mode[i] != ModeCopy) && (t_mode[i] != ModeZero);
    end
  end

  wire [Tasks-1:0] rd_pick_req;
  wire [Tasks-1:0] rd_grant;
  reg  [TaskW-1:0] rd_task;

  always @(*) begin : b_rd_task
    integer i;
    rd_task = {TaskW{1'b0}};
    for (i = 0; i < Tasks; i = i + 1) begin
      if (rd_grant[i]) begin
        rd_task = i[TaskW-1:0];
      end
    end
  end

  reg ag_valid_reg;
  reg [1:0] ag_op_reg;
  reg [TaskW-1:0] ag_task_reg;
  reg [LineW-1:0] ag_line_reg;
  reg ag_zero_reg;

  wire read_credit = ({1'b0, rq_count} + {4'd0, ag_valid_reg}) < ReadLimit;
  wire far_credit = ({1'b0, frq_count} + {4'd0, ag_valid_reg}) < ReadLimit;
  wire go_is_far = t_src_far[{{PadW{1'b0}}, go_head[GoW-1:LineW]}];
  wire go_is_zero = (t_mode[{{PadW{1'b0}}, go_head[GoW-1:LineW]}] == ModeZero);
  wire go_head_urgent = t_urgent[{{PadW{1'b0}}, go_head[GoW-1:LineW]}];
  wire rd_ok = read_room && read_credit && !dq_full && !cq_full && !yq_full;

  // An urgent read goes ahead of a claimed copy line of background work,
  // except on every fourth such choice, so that copies keep their bound.
  reg [1:0] go_skips_reg;
  wire go_turn = (go_skips_reg == 2'd3);
  wire rd_ahead = (|(rd_pick_req & t_urgent)) && !go_empty && !go_head_urgent && !go_turn && rd_ok;

  wire go_can = !go_empty && !xo_take && !rd_ahead &&
      (go_is_zero ? any_free : (read_room && (go_is_far ? far_credit : read_credit)));
  wire rd_can = (|rd_want) && !xo_take && !go_can && rd_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      go_skips_reg <= 2'd0;
    end else if (go_pop) begin
      go_skips_reg <= 2'd0;
    end else if (rd_ahead && !xo_take) begin
      go_skips_reg <= go_skips_reg + 2'd1;
    end
  end

  hic_mig_share #(
      .N(Tasks)
  ) u_read_share (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (rd_want),
      .demand (t_urgent),
      .advance(rd_can),
      .req    (rd_pick_req)
  );

  hic_rr_arb #(
      .N(Tasks)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rd_pick_req),
      .advance(rd_can),
      .grant  (rd_grant)
  );

  // the compressor output takes a slot only in a cycle the generator leaves
  assign co_take = co_valid && co_task_live && co_room && !go_can && !rd_can;
  assign go_pop  = go_can;
  assign ag_fire = xo_take || go_can || rd_can;
  assign ag_task = xo_take ? xo_job : go_can ? {{PadW{1'b0}}, go_head[GoW-1:LineW]} : rd_task;

  wire [LineW-1:0] ag_line = xo_take ? xo_line : go_can ? go_head[LineW-1:0] :
      t_rd_next[rd_task][LineW-1:0];
  wire [1:0] ag_op = xo_take ? OpDecompressed : go_can ? OpClaimed : OpRead;

  always @(posedge clk) begin
    if (!rst_n) begin
      ag_valid_reg <= 1'b0;
      ag_op_reg    <= OpRead;
      ag_task_reg  <= {TaskW{1'b0}};
      ag_line_reg  <= {LineW{1'b0}};
      ag_slot_reg  <= {SlotW{1'b0}};
      ag_zero_reg  <= 1'b0;
    end else begin
      ag_valid_reg <= ag_fire;
      if (ag_fire) begin
        ag_op_reg   <= ag_op;
        ag_task_reg <= ag_task;
        ag_line_reg <= ag_line;
        ag_slot_reg <= free_slot;
        ag_zero_reg <= go_can && go_is_zero && !xo_take;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Address generator, stage 1: form the addresses
  // ----------------------------------------------------------------------------
  wire [IdxW-1:0] src_chunk = src_list[ag_line_reg[LineW-1:3]*IdxW+:IdxW];
  wire [IdxW-1:0] dst_chunk = dst_list[ag_line_reg[LineW-1:3]*IdxW+:IdxW];
  wire [IdxW-1:0] src_frame = src_list[IdxW-1:0];
  wire [IdxW-1:0] dst_frame = dst_list[IdxW-1:0];

  wire [AddrW-1:0] src_chunk_addr = mgd_line + {3'b000, src_chunk, ag_line_reg[2:0]};
  wire [AddrW-1:0] dst_chunk_addr = mgd_line + {3'b000, dst_chunk, ag_line_reg[2:0]};
  wire [AddrW-1:0] src_frame_addr = t_src_far[ag_task_reg] ? {src_frame, ag_line_reg} :
      mgd_line + {src_frame, ag_line_reg};
  wire [AddrW-1:0] dst_frame_addr = t_dst_far[ag_task_reg] ? {dst_frame, ag_line_reg} :
      mgd_line + {dst_frame, ag_line_reg};
  wire [AddrW-1:0] ag_src_addr = t_src_chunks[ag_task_reg] ? src_chunk_addr : src_frame_addr;
  wire [AddrW-1:0] ag_dst_addr = t_dst_chunks[ag_task_reg] ? dst_chunk_addr : dst_frame_addr;

  wire [2:0] ag_mode = t_mode[ag_task_reg];
  wire ag_is_read = ag_valid_reg && (ag_op_reg != OpDecompressed) && !ag_zero_reg;
  wire [1:0] ag_use = ((ag_mode == ModePromote) || (ag_mode == ModeRead)) ? UseDecomp :
      (ag_mode == ModeDemote) ? UseComp : UseCopy;

  assign dq_push = ag_is_read && (ag_use == UseDecomp);
  assign cq_push = ag_is_read && (ag_use == UseComp);
  assign kq_push = ag_valid_reg && (ag_op_reg == OpDecompressed);

  // ----------------------------------------------------------------------------
  // Read issue
  // ----------------------------------------------------------------------------
  wire rr_far = s_src_far[rr_head];
  wire rr_to_queue = !rr_empty && !ag_is_read && !(rr_far ? frq_full : rq_full);
  assign rr_pop = rr_to_queue;
  assign read_push = ag_is_read || rr_to_queue;
  assign read_push_far = ag_is_read ? t_src_far[ag_task_reg] : rr_far;
  assign read_push_data = ag_is_read ? {ag_slot_reg, ag_src_addr} : {rr_head, s_src_addr[rr_head]};

  wire [SlotW-1:0] rq_slot;
  wire [SlotW-1:0] ws_tag;
  wire [SlotW-1:0] far_slot;

  // slot numbers leave at the full width of the downstream ID
  generate
    if (IdPadW > 0) begin : g_slot_pad
      assign gr_slot = {{IdPadW{1'b0}}, rq_slot};
      assign gw_slot = {{IdPadW{1'b0}}, ws_tag};
      assign fq_slot = {{IdPadW{1'b0}}, far_slot};
    end else begin : g_slot_full
      assign gr_slot = rq_slot;
      assign gw_slot = ws_tag;
      assign fq_slot = far_slot;
    end
  endgenerate

  assign gr_valid = !rq_empty;
  assign gr_addr  = rq_head[AddrW-1:0];
  assign rq_slot  = rq_head[ReadReqW-1:AddrW];

  // ----------------------------------------------------------------------------
  // Read returns
  // ----------------------------------------------------------------------------
  wire             ret_valid = grr_valid || fqr_take;
  wire [SlotW-1:0] ret_slot = grr_valid ? grr_slot[SlotW-1:0] : fqr_slot[SlotW-1:0];
  wire [      1:0] ret_resp = grr_valid ? grr_resp : fqr_resp;
  wire             ret_error = ret_valid && ret_resp[1];
  wire             ret_retry = ret_error && !s_retried[ret_slot];
  wire             ret_fail = ret_error && s_retried[ret_slot];
  wire [TaskW-1:0] ret_task = s_task[ret_slot];

  assign rr_push      = ret_retry;
  assign rr_push_slot = ret_slot;

  // ----------------------------------------------------------------------------
  // Claims
  // ----------------------------------------------------------------------------
  // claim generator for copies and zero fills
  reg [CONTEXTS-1:0] cl_want;
  always @(*) begin : b_cl_want
    integer i;
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      cl_want[i] = t_active[i] && !t_job_pend[i] && !t_bad[i] && !t_werr[i] &&
          ((t_mode[i] == ModeCopy) || (t_mode[i] == ModeZero)) &&
          (t_claim_next[i] < 7'd64);
    end
  end

  wire [CONTEXTS-1:0] cl_pick_req;
  wire [CONTEXTS-1:0] cl_grant;
  reg [CTX_W-1:0] cl_task;
  always @(*) begin : b_cl_task
    integer i;
    cl_task = {CTX_W{1'b0}};
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      if (cl_grant[i]) begin
        cl_task = i[CTX_W-1:0];
      end
    end
  end

  // A claim of a line already in a slot never enters the go queue, so it is
  // not held back by it. Zero fills in that queue wait for a free slot, and
  // the slots may all hold decompressed lines that wait for their claims.
  wire lc_free = !lc_valid || lc_ready;
  wire claim_room = ({1'b0, co_count} + {1'b0, go_count} + {5'd0, lc_valid}) < ClaimLimit;
  wire slot_claim_room = ({1'b0, co_count} + {5'd0, lc_valid}) < ClaimLimit;
  wire lc_from_slot = lc_free && slot_claim_room && !kq_empty;
  wire lc_from_gen = lc_free && claim_room && kq_empty && (|cl_want);

  hic_mig_share #(
      .N(CONTEXTS)
  ) u_claim_share (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (cl_want),
      .demand (t_urgent[CONTEXTS-1:0]),
      .advance(lc_from_gen),
      .req    (cl_pick_req)
  );

  hic_rr_arb #(
      .N(CONTEXTS)
  ) u_claim_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cl_pick_req),
      .advance(lc_from_gen),
      .grant  (cl_grant)
  );

  reg             lc_slot_valid_reg;
  reg [SlotW-1:0] lc_slot_reg;

  assign kq_pop = lc_from_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      lc_valid          <= 1'b0;
      lc_ctx            <= {CTX_W{1'b0}};
      lc_line           <= {LineW{1'b0}};
      lc_redo           <= 1'b0;
      lc_slot_valid_reg <= 1'b0;
      lc_slot_reg       <= {SlotW{1'b0}};
    end else if (lc_free) begin
      lc_valid <= lc_from_slot || lc_from_gen;
      if (lc_from_slot) begin
        lc_ctx            <= s_task[kq_head][CTX_W-1:0];
        lc_line           <= s_line[kq_head];
        lc_redo           <= 1'b0;
        lc_slot_valid_reg <= 1'b1;
        lc_slot_reg       <= kq_head;
      end else if (lc_from_gen) begin
        lc_ctx            <= cl_task;
        lc_line           <= t_claim_next[{{PadW{1'b0}}, cl_task}][LineW-1:0];
        lc_redo           <= t_redo[{{PadW{1'b0}}, cl_task}];
        lc_slot_valid_reg <= 1'b0;
      end
    end
  end

  wire lc_fire = lc_valid && lc_ready;
  assign co_push      = lc_fire;
  assign co_push_data = {lc_slot_valid_reg, lc_slot_reg};

  // claim results, in claim order
  wire             cr_has_slot = co_head[ClaimW-1];
  wire [SlotW-1:0] cr_slot = co_head[SlotW-1:0];
  wire [CTX_W-1:0] cr_task = lcr_ctx;
  wire [LineW-1:0] cr_line = lcr_line;
  wire             cr_go = lcr_valid && lcr_go;
  wire             cr_nogo = lcr_valid && !lcr_go;

  assign co_pop       = lcr_valid;
  assign go_push      = cr_go && !cr_has_slot;
  assign go_push_data = {cr_task, cr_line};

  // ----------------------------------------------------------------------------
  // Copy order: reads that become writes
  // ----------------------------------------------------------------------------
  wire yq_head_ready = !yq_empty && s_rd_done[yq_head];
  wire yq_head_failed = s_failed[yq_head];
  wire mq_head_write;
  wire gbr_ok_final;
  wire gbr_fail_final;
  wire yq_ld_block = gbr_ok_final || gbr_fail_final;

  assign yq_push_slot = ag_slot_reg;
  assign yq_push = ag_valid_reg && (ag_zero_reg || (ag_is_read && (ag_use == UseCopy)));

  wire yq_to_write = yq_head_ready && !yq_head_failed && !(cr_go && cr_has_slot) &&
      !mq_head_write && !wq_full;
  wire yq_to_fail = yq_head_ready && yq_head_failed && !yq_ld_block;
  assign yq_pop = yq_to_write || yq_to_fail;

  // ----------------------------------------------------------------------------
  // Compressor output: chunk per eight lines
  // ----------------------------------------------------------------------------
  wire [TaskW-1:0] mq_task = s_task[mq_head];
  wire [LineW-1:0] mq_line = s_line[mq_head];
  wire             mq_need_chunk = (mq_line[LineW-1:3] >= t_chunks[mq_task]);
  reg              ca_wait_reg;
  wire             mq_drop = !mq_empty && t_nospace[mq_task];
  assign mq_head_write = !mq_empty && !mq_drop && !mq_need_chunk && !(cr_go && cr_has_slot) &&
      !wq_full;
  assign mq_pop = mq_drop || mq_head_write;

  wire ca_start = !mq_empty && !mq_drop && mq_need_chunk && !ca_valid && !ca_wait_reg;

  // A demote that runs out of chunks keeps its compressor job and drops the
  // output, because only the final status tells an incompressible page from a
  // block, so no job is ever cancelled.
  assign cx_valid = 1'b0;
  assign cx_ctx   = {CTX_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_valid    <= 1'b0;
      ca_task     <= {CTX_W{1'b0}};
      ca_wait_reg <= 1'b0;
    end else begin
      if (ca_start) begin
        ca_valid <= 1'b1;
        ca_task  <= mq_task[CTX_W-1:0];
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

  // ----------------------------------------------------------------------------
  // Write queue and write issue
  // ----------------------------------------------------------------------------
  assign wq_push = (cr_go && cr_has_slot) || mq_head_write || yq_to_write;
  assign wq_push_slot = (cr_go && cr_has_slot) ? cr_slot : mq_head_write ? mq_head : yq_head;

  // data buffer read port: writes, then decompressor, then compressor
  localparam integer WriteW = SlotW + AddrW + 1 + DataW;
  localparam integer DecompW = TaskW + DataW;
  localparam integer CompW = CTX_W + DataW;
  wire               ws_full;
  wire               ws_empty;
  wire [        1:0] ws_count;
  wire [ WriteW-1:0] ws_head;
  wire               ws_pop;
  wire               xs_full;
  wire               xs_empty;
  wire [        1:0] xs_count;
  wire [DecompW-1:0] xs_head;
  wire               cs_full;
  wire               cs_empty;
  wire [        1:0] cs_count;
  wire [  CompW-1:0] cs_head;

  reg                wf_valid_reg;
  reg                wf_retry_reg;
  reg  [  SlotW-1:0] wf_slot_reg;
  reg  [  SlotW-1:0] wf_tag_reg;
  reg                xf_valid_reg;
  reg  [  SlotW-1:0] xf_slot_reg;
  reg                cf_valid_reg;
  reg  [  SlotW-1:0] cf_slot_reg;

  wire               ws_room = ({1'b0, ws_count} + {2'd0, wf_valid_reg}) < 3'd2;
  wire               xs_room = ({1'b0, xs_count} + {2'd0, xf_valid_reg}) < 3'd2;
  wire               cs_room = ({1'b0, cs_count} + {2'd0, cf_valid_reg}) < 3'd2;

  wire               wf_from_retry = ws_room && !wr_empty;
  wire               wf_from_queue = ws_room && wr_empty && !wq_empty && any_tag;
  wire               wf_fire = wf_from_retry || wf_from_queue;
  wire [  SlotW-1:0] wf_tag = wf_from_retry ? wr_head : free_tag;
  wire               dq_head_ready = !dq_empty && s_rd_done[dq_head];
  wire               cq_head_ready = !cq_empty && s_rd_done[cq_head];
  wire               xf_fire = xs_room && dq_head_ready && !wf_from_queue;
  wire               cf_fire = cs_room && cq_head_ready && !wf_from_queue && !xf_fire;

  assign wr_pop = wf_from_retry;
  assign wq_pop = wf_from_queue;
  assign dq_pop = xf_fire;
  assign cq_pop = cf_fire;

  always @(*) begin
    buf_ren   = wf_from_queue || xf_fire || cf_fire;
    buf_raddr = wf_from_queue ? wq_head : xf_fire ? dq_head : cq_head;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wf_valid_reg <= 1'b0;
      wf_retry_reg <= 1'b0;
      xf_valid_reg <= 1'b0;
      cf_valid_reg <= 1'b0;
      wf_slot_reg  <= {SlotW{1'b0}};
      wf_tag_reg   <= {SlotW{1'b0}};
      xf_slot_reg  <= {SlotW{1'b0}};
      cf_slot_reg  <= {SlotW{1'b0}};
    end else begin
      wf_valid_reg <= wf_fire;
      xf_valid_reg <= xf_fire;
      cf_valid_reg <= cf_fire;
      if (wf_fire) begin
        wf_retry_reg <= wf_from_retry;
        wf_slot_reg  <= wq_head;
        wf_tag_reg   <= wf_tag;
      end
      if (xf_fire) begin
        xf_slot_reg <= dq_head;
      end
      if (cf_fire) begin
        cf_slot_reg <= cq_head;
      end
    end
  end

  // write data: the slot on the first issue, the tag copy on the retry
  wire [DataW-1:0] tag_rdata;
  wire wf_first = wf_valid_reg && !wf_retry_reg;
  wire [DataW-1:0] wf_data = wf_retry_reg ? tag_rdata :
      s_zero[wf_slot_reg] ? {DataW{1'b0}} : buf_rdata;

  hic_ram_1r1w #(
      .WIDTH(DataW),
      .DEPTH(Slots)
  ) u_tag_ram (
      .clk  (clk),
      .wen  (wf_first),
      .waddr(wf_tag_reg),
      .wdata(wf_data),
      .ren  (wf_from_retry),
      .raddr(wr_head),
      .rdata(tag_rdata)
  );
  wire [CTX_W-1:0] comp_ctx = s_task[cf_slot_reg][CTX_W-1:0];

  hic_fifo #(
      .WIDTH(WriteW),
      .DEPTH(2)
  ) u_write_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wf_valid_reg),
      .push_data({wf_tag_reg, wt_addr[wf_tag_reg], wt_far[wf_tag_reg], wf_data}),
      .full     (ws_full),
      .pop      (ws_pop),
      .pop_data (ws_head),
      .empty    (ws_empty),
      .count    (ws_count)
  );

  hic_fifo #(
      .WIDTH(DecompW),
      .DEPTH(2)
  ) u_decomp_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (xf_valid_reg),
      .push_data({s_task[xf_slot_reg], buf_rdata}),
      .full     (xs_full),
      .pop      (xi_valid && xi_ready),
      .pop_data (xs_head),
      .empty    (xs_empty),
      .count    (xs_count)
  );

  hic_fifo #(
      .WIDTH(CompW),
      .DEPTH(2)
  ) u_comp_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cf_valid_reg),
      .push_data({comp_ctx, buf_rdata}),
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

  wire ws_head_far = ws_head[DataW];
  assign gw_valid = !ws_empty && !ws_head_far;
  assign ws_tag   = ws_head[WriteW-1-:SlotW];
  assign gw_addr  = ws_head[DataW+1+:AddrW];
  assign gw_data  = ws_head[DataW-1:0];
  assign gw_strb  = {`HIC_STRB_W{1'b1}};

  // ----------------------------------------------------------------------------
  // Far-tier line port
  // ----------------------------------------------------------------------------
  generate
    if (FAR_EN != 0) begin : g_far
      wire far_write = !ws_empty && ws_head_far;
      wire far_read = !frq_empty;
      reg  stall_reg;
      reg  stall_write_reg;

      // A stalled request keeps its kind, so a write that reaches the
      // head behind a stalled read waits for it.
      wire pick_write = stall_reg ? stall_write_reg : far_write;

      always @(posedge clk) begin
        if (!rst_n) begin
          stall_reg       <= 1'b0;
          stall_write_reg <= 1'b0;
        end else begin
          stall_reg       <= fq_valid && !fq_ready;
          stall_write_reg <= pick_write;
        end
      end

      assign fq_valid = pick_write ? far_write : far_read;
      assign fq_write = pick_write;
      assign fq_addr  = pick_write ? ws_head[DataW+1+:AddrW] : frq_head[AddrW-1:0];
      assign far_slot = pick_write ? ws_tag : frq_head[ReadReqW-1:AddrW];
      assign fq_data  = ws_head[DataW-1:0];
      assign ws_pop   = (gw_valid && gw_ready) || (pick_write && far_write && fq_ready);
      assign rq_pop   = gr_valid && gr_ready;
      assign frq_pop  = !pick_write && far_read && fq_ready;
    end else begin : g_near
      assign fq_valid = 1'b0;
      assign fq_write = 1'b0;
      assign fq_addr  = {AddrW{1'b0}};
      assign far_slot = {SlotW{1'b0}};
      assign fq_data  = {DataW{1'b0}};
      assign ws_pop   = gw_valid && gw_ready;
      assign rq_pop   = gr_valid && gr_ready;
      assign frq_pop  = 1'b0;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Write responses
  // ----------------------------------------------------------------------------
  wire             wb_valid = gbr_valid || ((FAR_EN != 0) && fqb_valid && !gbr_valid);
  wire [SlotW-1:0] wb_tag = gbr_valid ? gbr_slot[SlotW-1:0] : fqb_slot[SlotW-1:0];
  wire [      1:0] wb_resp = gbr_valid ? gbr_resp : fqb_resp;
  wire             wb_error = wb_valid && wb_resp[1];
  wire             wb_retry = wb_error && !wt_retried[wb_tag];
  wire [TaskW-1:0] wb_task = wt_task[wb_tag];

  assign gbr_ok_final   = wb_valid && !wb_resp[1];
  assign gbr_fail_final = wb_error && wt_retried[wb_tag];
  assign wr_push        = wb_retry;
  assign wr_push_slot   = wb_tag;

  // line done reports
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
      ld_ctx   <= {CTX_W{1'b0}};
      ld_line  <= {LineW{1'b0}};
      ld_ok    <= 1'b0;
    end else begin
      ld_valid <= ((gbr_ok_final || gbr_fail_final) && wt_claimed[wb_tag]) ||
          (yq_to_fail && s_claimed[yq_head]);
      if (gbr_ok_final || gbr_fail_final) begin
        ld_ctx  <= wb_task[CTX_W-1:0];
        ld_line <= wt_line[wb_tag];
        ld_ok   <= gbr_ok_final;
      end else begin
        ld_ctx  <= s_task[yq_head][CTX_W-1:0];
        ld_line <= s_line[yq_head];
        ld_ok   <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Slot state update
  // ----------------------------------------------------------------------------
  wire [Slots-1:0] slot_alloc = (xo_take || co_take || (ag_fire && !xo_take)) ?
      free_onehot : {Slots{1'b0}};
  wire [Slots-1:0] free_write = wf_first ? ({{(Slots - 1) {1'b0}}, 1'b1} << wf_slot_reg) :
      {Slots{1'b0}};
  wire [Slots-1:0] free_nogo = (cr_nogo && cr_has_slot) ?
      ({{(Slots - 1) {1'b0}}, 1'b1} << cr_slot) : {Slots{1'b0}};
  wire [Slots-1:0] free_decomp = xf_fire ? ({{(Slots - 1) {1'b0}}, 1'b1} << dq_head) :
      {Slots{1'b0}};
  wire [Slots-1:0] free_comp = cf_fire ? ({{(Slots - 1) {1'b0}}, 1'b1} << cq_head) : {Slots{1'b0}};
  wire [Slots-1:0] free_copy = yq_to_fail ? ({{(Slots - 1) {1'b0}}, 1'b1} << yq_head) :
      {Slots{1'b0}};
  wire [Slots-1:0] free_drop = mq_drop ? ({{(Slots - 1) {1'b0}}, 1'b1} << mq_head) : {Slots{1'b0}};
  wire [Slots-1:0] slot_free = free_write | free_nogo | free_decomp | free_comp | free_copy |
      free_drop;

  // Slots are allocated only by the address generator or an engine output, and
  // a slot is allocated and freed in the same cycle only when the free one is
  // the registered copy of a different slot.
  wire alloc_any = xo_take || co_take || (ag_fire && !xo_take);
  wire [TaskW-1:0] alloc_task = xo_take ? xo_job : co_take ? {{PadW{1'b0}}, co_ctx} : ag_task;
  wire [LineW-1:0] alloc_line = xo_take ? xo_line : co_take ? co_index : ag_line;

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
      free_count_reg <= Slots[SlotW:0];
    end else begin
      s_busy         <= (s_busy & ~slot_free) | slot_alloc;
      free_count_reg <= free_count;
      for (i = 0; i < Slots; i = i + 1) begin
        if (slot_alloc[i]) begin
          s_rd_done[i] <= xo_take || co_take || (go_can && go_is_zero);
          s_failed[i]  <= 1'b0;
          s_retried[i] <= 1'b0;
          s_zero[i]    <= go_can && go_is_zero && !xo_take;
          s_claimed[i] <= xo_take || go_can;
          s_src_far[i] <= 1'b0;
          s_dst_far[i] <= 1'b0;
        end else begin
          if (ret_valid && (ret_slot == i[SlotW-1:0])) begin
            s_rd_done[i] <= !ret_retry;
            s_failed[i]  <= ret_fail;
            s_retried[i] <= 1'b1;
          end
          if (ag_valid_reg && (ag_slot_reg == i[SlotW-1:0])) begin
            s_src_far[i] <= t_src_far[ag_task_reg];
            s_dst_far[i] <= t_dst_far[ag_task_reg];
          end
        end
      end
    end
  end

  always @(posedge clk) begin : b_slot_fields
    integer i;
    for (i = 0; i < Slots; i = i + 1) begin
      if (alloc_any && free_onehot[i]) begin
        s_task[i] <= alloc_task;
        s_line[i] <= alloc_line;
      end
      if (ag_valid_reg && (ag_slot_reg == i[SlotW-1:0])) begin
        s_src_addr[i] <= ag_src_addr;
        s_dst_addr[i] <= ag_dst_addr;
      end
      if (mq_head_write && (mq_head == i[SlotW-1:0])) begin
        s_dst_addr[i] <= mgd_line + {3'b000, t_cur_chunk[mq_task], mq_line[2:0]};
      end
    end
  end

  // tags are taken at the first issue and freed at the final response
  wire [Slots-1:0] tag_take = (wf_fire && !wf_from_retry) ? tag_onehot : {Slots{1'b0}};
  wire [Slots-1:0] tag_free = (gbr_ok_final || gbr_fail_final) ?
      ({{(Slots - 1) {1'b0}}, 1'b1} << wb_tag) : {Slots{1'b0}};

  always @(posedge clk) begin : b_tags
    integer i;
    if (!rst_n) begin
      wt_busy    <= {Slots{1'b0}};
      wt_retried <= {Slots{1'b0}};
      wt_claimed <= {Slots{1'b0}};
      wt_far     <= {Slots{1'b0}};
    end else begin
      wt_busy <= (wt_busy & ~tag_free) | tag_take;
      for (i = 0; i < Slots; i = i + 1) begin
        if (tag_take[i]) begin
          wt_retried[i] <= 1'b0;
          wt_claimed[i] <= s_claimed[wq_head];
          wt_far[i]     <= s_dst_far[wq_head];
        end else if (wb_retry && (wb_tag == i[SlotW-1:0])) begin
          wt_retried[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_tag_fields
    integer i;
    for (i = 0; i < Slots; i = i + 1) begin
      if (tag_take[i]) begin
        wt_task[i] <= s_task[wq_head];
        wt_line[i] <= s_line[wq_head];
        wt_addr[i] <= s_dst_addr[wq_head];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Job starts
  // ----------------------------------------------------------------------------
  reg [Tasks-1:0] xj_want;
  reg [CONTEXTS-1:0] cj_want;
  always @(*) begin : b_xj_want
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      xj_want[i] = t_active[i] && t_job_pend[i] &&
          ((t_mode[i] == ModePromote) || (t_mode[i] == ModeRead));
    end
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      cj_want[i] = t_active[i] && t_job_pend[i] && (t_mode[i] == ModeDemote);
    end
  end

  wire [   Tasks-1:0] xj_pick_req;
  wire [   Tasks-1:0] xj_grant;
  wire [CONTEXTS-1:0] cj_grant;
  reg                 xj_valid_reg;
  reg  [   TaskW-1:0] xj_job_reg;
  reg                 xj_demand_reg;
  reg                 cj_valid_reg;
  reg  [   CTX_W-1:0] cj_ctx_reg;
  reg  [   TaskW-1:0] xj_pick;
  reg  [   CTX_W-1:0] cj_pick;

  always @(*) begin : b_xj_pick
    integer i;
    xj_pick = {TaskW{1'b0}};
    cj_pick = {CTX_W{1'b0}};
    for (i = 0; i < Tasks; i = i + 1) begin
      if (xj_grant[i]) begin
        xj_pick = i[TaskW-1:0];
      end
    end
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      if (cj_grant[i]) begin
        cj_pick = i[CTX_W-1:0];
      end
    end
  end

  // A demote task is cancelled until its compressor job starts. An offer
  // that no engine has taken is withdrawn, so a host write that aborted the
  // demote does not wait for a busy compressor.
  wire xj_fire = xj_valid && xj_ready;
  wire cj_fire = cj_valid && cj_ready;

  // Background jobs are offered only while two engines are free, so one never
  // waits in the start register ahead of an urgent job. The spare flag is
  // taken from the previous cycle to keep the decompressor input off the job
  // pick. Engines are only taken by a start from this register, so a flag
  // sampled in a cycle without a start still holds.
  reg  xj_spare_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      xj_spare_reg <= 1'b0;
    end else begin
      xj_spare_reg <= xj_spare && !xj_fire;
    end
  end

  wire [Tasks-1:0] xj_want_ready = xj_spare_reg ? xj_want : (xj_want & t_urgent);
  wire xj_load = !xj_valid_reg && (|xj_want_ready);
  wire cj_load = !cj_valid_reg && (|cj_want);

  reg [Tasks-1:0] cancel_ok;
  always @(*) begin : b_cancel_ok
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      cancel_ok[i] = t_active[i] && t_job_pend[i] && (t_mode[i] == ModeDemote) &&
          !(cj_fire && ({{PadW{1'b0}}, cj_ctx_reg} == i[TaskW-1:0]));
    end
  end

  wire cj_withdraw = ts_cancel && cj_valid_reg && !cj_ready && ({{PadW{1'b0}}, cj_ctx_reg} == ts_task);
  wire cj_load_cancel = ts_cancel && ({{PadW{1'b0}}, cj_pick} == ts_task);

  hic_mig_share #(
      .N(Tasks)
  ) u_xj_share (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (xj_want_ready),
      .demand (t_urgent),
      .advance(xj_load),
      .req    (xj_pick_req)
  );

  hic_rr_arb #(
      .N(Tasks)
  ) u_xj_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (xj_pick_req),
      .advance(xj_load),
      .grant  (xj_grant)
  );

  hic_rr_arb #(
      .N(CONTEXTS)
  ) u_cj_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cj_want),
      .advance(cj_load),
      .grant  (cj_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      xj_valid_reg <= 1'b0;
      xj_job_reg <= {TaskW{1'b0}};
      xj_demand_reg <= 1'b0;
      cj_valid_reg <= 1'b0;
      cj_ctx_reg <= {CTX_W{1'b0}};
    end else begin
      if (xj_load) begin
        xj_valid_reg <= 1'b1;
        xj_job_reg <= xj_pick;
        xj_demand_reg <= t_urgent[xj_pick];
      end else if (xj_fire) begin
        xj_valid_reg <= 1'b0;
      end else if (xj_valid_reg && t_urgent[xj_job_reg]) begin
        xj_demand_reg <= 1'b1;
      end
      if (cj_load && !cj_load_cancel) begin
        cj_valid_reg <= 1'b1;
        cj_ctx_reg   <= cj_pick;
      end else if (cj_fire || cj_withdraw) begin
        cj_valid_reg <= 1'b0;
      end
    end
  end

  assign xj_valid  = xj_valid_reg;
  assign xj_job    = xj_job_reg;
  assign xj_length = t_length[xj_job_reg];
  assign xj_demand = xj_demand_reg;
  assign xj_urgent = t_urgent;
  assign cj_valid  = cj_valid_reg;
  assign cj_ctx    = cj_ctx_reg;

  // ----------------------------------------------------------------------------
  // Task done
  // ----------------------------------------------------------------------------
  reg [Tasks-1:0] done_want;
  always @(*) begin : b_done_want
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      done_want[i] = t_active[i] && !t_job_pend[i] && (t_pending[i] == {PendW{1'b0}});
      case (t_mode[i])
        ModePromote, ModeRead, ModeDemote: done_want[i] = done_want[i] && t_job_done[i];
        ModeZero, ModeCopy:
        done_want[i] = done_want[i] && ((t_claim_next[i] == 7'd64) || t_bad[i] || t_werr[i]);
        default: done_want[i] = done_want[i] && (t_rd_next[i] >= t_lines[i]);
      endcase
    end
  end

  // a failed promote answers its trigger with SLVERR on the way out
  wire [Tasks-1:0] done_grant;
  reg  [TaskW-1:0] done_task;
  always @(*) begin : b_done_task
    integer i;
    done_task = {TaskW{1'b0}};
    for (i = 0; i < Tasks; i = i + 1) begin
      if (done_grant[i]) begin
        done_task = i[TaskW-1:0];
      end
    end
  end

  wire done_failed = t_bad[done_task] || t_werr[done_task] || t_malformed[done_task] ||
      t_nospace[done_task] || t_cancel[done_task];
  wire done_trig_err = t_trig[done_task] && done_failed;
  wire pf_from_xo = xo_take && xo_trig_hit;
  wire done_fire = (|done_want) && !(done_trig_err && (pf_full || pf_from_xo));

  hic_rr_arb #(
      .N(Tasks)
  ) u_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (done_want),
      .advance(done_fire),
      .grant  (done_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      td_valid     <= 1'b0;
      td_task      <= {TaskW{1'b0}};
      td_status    <= StatusOk;
      td_cs_status <= `HIC_CS_BLOCK;
      td_cs_length <= {`HIC_BLOCK_LEN_W{1'b0}};
    end else begin
      td_valid <= done_fire;
      if (done_fire) begin
        td_task <= done_task;
        td_status    <= t_cancel[done_task] ? StatusCancelled :
                        t_nospace[done_task] ? StatusNoSpace :
                        t_bad[done_task] ? StatusReadError :
                        t_werr[done_task] ? StatusWriteError :
                        t_malformed[done_task] ? StatusMalformed : StatusOk;
        td_cs_status <= t_cs_status[done_task];
        td_cs_length <= t_length[done_task];
      end
    end
  end

  // forwarded trigger lines
  localparam integer ForwardW = `HIC_TAG_W + 2 + DataW;
  wire [ForwardW-1:0] pf_head;
  wire                pf_empty;
  wire [         1:0] pf_count;

  hic_fifo #(
      .WIDTH(ForwardW),
      .DEPTH(2)
  ) u_forward (
      .clk(clk),
      .rst_n(rst_n),
      .push(pf_from_xo || (done_fire && done_trig_err)),
      .push_data(pf_from_xo ? {t_trig_tag[xo_job], `HIC_RESP_OKAY, xo_data} :
                 {t_trig_tag[done_task], `HIC_RESP_SLVERR, {DataW{1'b0}}}),
      .full(pf_full),
      .pop(pf_valid && pf_ready),
      .pop_data(pf_head),
      .empty(pf_empty),
      .count(pf_count)
  );

  assign pf_valid = !pf_empty;
  assign pf_tag   = pf_head[ForwardW-1-:`HIC_TAG_W];
  assign pf_resp  = pf_head[DataW+:2];
  assign pf_data  = pf_head[DataW-1:0];

  // ----------------------------------------------------------------------------
  // Task state update
  // ----------------------------------------------------------------------------
  wire lc_gen_fire = lc_from_gen;
  wire rd_fire = rd_can;
  wire xs_here = xs_valid && t_active[xs_job] &&
      ((t_mode[xs_job] == ModePromote) || (t_mode[xs_job] == ModeRead));
  wire cs_here = cs_valid && t_active[{{PadW{1'b0}}, cs_ctx}] && (t_mode[{{PadW{1'b0}}, cs_ctx}] == ModeDemote);
  wire mal_final = xs_here && !xs_ok && !t_bad[xs_job] && t_mal_retry[xs_job];
  wire mal_restart = xs_here && !xs_ok && !t_bad[xs_job] && !t_mal_retry[xs_job];

  reg [2:0] inc[0:Tasks-1];
  reg [2:0] dec[0:Tasks-1];

  always @(*) begin : b_pending_step
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      inc[i] = {2'b00, lc_gen_fire && ({{PadW{1'b0}}, cl_task} == i[TaskW-1:0])} +
               {2'b00, rd_fire && (rd_task == i[TaskW-1:0])} +
               {2'b00, xo_take && (xo_job == i[TaskW-1:0])} +
               {2'b00, co_take && ({{PadW{1'b0}}, co_ctx} == i[TaskW-1:0])};
      dec[i] = {2'b00, cr_nogo && ({{PadW{1'b0}}, cr_task} == i[TaskW-1:0])} +
               {2'b00, xf_fire && (s_task[dq_head] == i[TaskW-1:0])} +
               {2'b00, cf_fire && (s_task[cq_head] == i[TaskW-1:0])} +
               {2'b00, yq_to_fail && (s_task[yq_head] == i[TaskW-1:0])} +
               {2'b00, (gbr_ok_final || gbr_fail_final) && (wb_task == i[TaskW-1:0])} +
               {2'b00, mq_drop && (mq_task == i[TaskW-1:0])};
    end
  end

  always @(posedge clk) begin : b_tasks
    integer i;
    if (!rst_n) begin
      t_active    <= {Tasks{1'b0}};
      t_rd_en     <= {Tasks{1'b0}};
      t_job_pend  <= {Tasks{1'b0}};
      t_job_done  <= {Tasks{1'b0}};
      t_demand    <= {Tasks{1'b0}};
      t_redo      <= {Tasks{1'b0}};
      t_mal_retry <= {Tasks{1'b0}};
      t_malformed <= {Tasks{1'b0}};
      t_bad       <= {Tasks{1'b0}};
      t_werr      <= {Tasks{1'b0}};
      t_nospace   <= {Tasks{1'b0}};
      t_cancel    <= {Tasks{1'b0}};
      t_trig      <= {Tasks{1'b0}};
      for (i = 0; i < Tasks; i = i + 1) begin
        t_pending[i]    <= {PendW{1'b0}};
        t_rd_next[i]    <= 7'd0;
        t_claim_next[i] <= 7'd0;
        t_out_count[i]  <= 7'd0;
        t_skip[i]       <= 7'd0;
        t_chunks[i]     <= 3'd0;
        t_mode[i]       <= ModeRead;
      end
    end else begin
      for (i = 0; i < Tasks; i = i + 1) begin
        t_pending[i] <= t_pending[i] + {{(PendW - 3) {1'b0}}, inc[i]} -
            {{(PendW - 3) {1'b0}}, dec[i]};

        if (ts_start && (ts_task == i[TaskW-1:0])) begin
          t_active[i] <= 1'b1;
          t_mode[i] <= ts_mode;
          t_lines[i] <= ts_lines;
          t_length[i] <= ts_length;
          t_rd_next[i] <= 7'd0;
          t_claim_next[i] <= 7'd0;
          t_out_count[i] <= 7'd0;
          t_skip[i] <= 7'd0;
          t_chunks[i] <= 3'd0;
          t_rd_en[i] <= (ts_mode == ModeMove);
          t_job_pend[i]   <= (ts_mode == ModePromote) || (ts_mode == ModeRead) ||
              (ts_mode == ModeDemote);
          t_job_done[i] <= 1'b0;
          t_demand[i] <= ts_demand;
          t_redo[i] <= ts_redo;
          t_src_chunks[i] <= ts_src_chunks;
          t_dst_chunks[i] <= ts_dst_chunks;
          t_src_far[i] <= ts_src_far;
          t_dst_far[i] <= ts_dst_far;
          t_mal_retry[i] <= 1'b0;
          t_malformed[i] <= 1'b0;
          t_bad[i] <= 1'b0;
          t_werr[i] <= 1'b0;
          t_nospace[i] <= 1'b0;
          t_cancel[i] <= 1'b0;
          t_trig[i] <= ts_trig;
          t_trig_tag[i] <= ts_tag;
          t_trig_line[i] <= ts_line;
          t_cs_status[i] <= `HIC_CS_BLOCK;
        end else begin
          if (done_fire && (done_task == i[TaskW-1:0])) begin
            t_active[i] <= 1'b0;
            if (done_trig_err) begin
              t_trig[i] <= 1'b0;
            end
          end
          if (lc_gen_fire && ({{PadW{1'b0}}, cl_task} == i[TaskW-1:0])) begin
            t_claim_next[i] <= t_claim_next[i] + 7'd1;
          end
          if (rd_fire && (rd_task == i[TaskW-1:0])) begin
            t_rd_next[i] <= t_rd_next[i] + 7'd1;
          end
          if (xo_valid && xo_ready && (xo_job == i[TaskW-1:0]) && xo_task_live) begin
            t_out_count[i] <= {1'b0, xo_line} + 7'd1;
            if (xo_take && xo_trig_hit) begin
              t_trig[i] <= 1'b0;
            end
          end
          if ((xj_fire && (xj_job == i[TaskW-1:0])) ||
              (cj_fire && ({{PadW{1'b0}}, cj_ctx} == i[TaskW-1:0]))) begin
            t_job_pend[i] <= 1'b0;
            t_rd_en[i]    <= 1'b1;
          end
          if (ts_cancel && (ts_task == i[TaskW-1:0]) && cancel_ok[i]) begin
            t_job_pend[i] <= 1'b0;
            t_job_done[i] <= 1'b1;
            t_cancel[i]   <= 1'b1;
          end
          if (xs_here && (xs_job == i[TaskW-1:0])) begin
            if (mal_restart) begin
              t_mal_retry[i] <= 1'b1;
              t_job_pend[i]  <= 1'b1;
              t_rd_en[i]     <= 1'b0;
              t_rd_next[i]   <= 7'd0;
              t_skip[i]      <= (t_out_count[i] > t_skip[i]) ? t_out_count[i] : t_skip[i];
              t_out_count[i] <= 7'd0;
            end else begin
              t_job_done[i]  <= 1'b1;
              t_malformed[i] <= mal_final;
            end
          end
          if (cs_here && ({{PadW{1'b0}}, cs_ctx} == i[TaskW-1:0])) begin
            t_job_done[i]  <= 1'b1;
            t_cs_status[i] <= cs_status;
            t_length[i]    <= cs_length;
          end
          if (ret_fail && (ret_task == i[TaskW-1:0])) begin
            t_bad[i] <= 1'b1;
          end
          if (gbr_fail_final && (wb_task == i[TaskW-1:0])) begin
            t_werr[i] <= 1'b1;
          end
          if (cn_valid && ({{PadW{1'b0}}, ca_task} == i[TaskW-1:0])) begin
            if (cn_ok) begin
              t_chunks[i]    <= t_chunks[i] + 3'd1;
              t_cur_chunk[i] <= cn_index;
            end else begin
              t_nospace[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Error records
  // ----------------------------------------------------------------------------
  wire                   rd_err_ev = ret_fail;
  wire                   wr_err_ev = gbr_fail_final;
  wire                   mal_err_ev = mal_final;
  wire [            2:0] err_events = {2'b00, rd_err_ev} + {2'b00, wr_err_ev} + {2'b00, mal_err_ev};

  reg                    ev_valid_reg;
  reg  [            7:0] ev_code_reg;
  reg  [           23:0] ev_info_reg;
  reg  [            2:0] ev_drop_reg;
  wire [`HIC_PAGE_W-1:0] ev_page;

  wire                   ret_is_far = grr_valid ? 1'b0 : 1'b1;
  wire                   wb_is_far = gbr_valid ? 1'b0 : 1'b1;

  // The interrupt logic sees only the record passed on, so a record whose
  // code raises ERROR goes ahead of the others of its cycle.
  wire                   rd_raises = rd_err_ev && ret_is_far;
  wire                   wr_raises = wr_err_ev && wb_is_far;
  wire                   any_raises = rd_raises || wr_raises || mal_err_ev;
  wire                   rd_pick = any_raises ? rd_raises : rd_err_ev;
  wire                   wr_pick = !rd_pick && (any_raises ? wr_raises : wr_err_ev);

  hic_ram_1r1w #(
      .WIDTH(`HIC_PAGE_W),
      .DEPTH(Tasks)
  ) u_page_ram (
      .clk  (clk),
      .wen  (ts_start),
      .waddr(ts_task),
      .wdata(ts_page),
      .ren  (err_events != 3'd0),
      .raddr(rd_pick ? ret_task : wr_pick ? wb_task : xs_job),
      .rdata(ev_page)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
      ev_code_reg  <= 8'd0;
      ev_info_reg  <= 24'd0;
      ev_drop_reg  <= 3'd0;
      err_valid    <= 1'b0;
      err_rec      <= {`HIC_ERR_W{1'b0}};
      err_drop     <= {ERR_DROP_W{1'b0}};
    end else begin
      ev_valid_reg <= (err_events != 3'd0);
      ev_drop_reg  <= (err_events != 3'd0) ? err_events - 3'd1 : 3'd0;
      if (rd_pick) begin
        ev_code_reg <= ret_is_far ? `HIC_EC_FAR : `HIC_EC_MIG_RD;
        ev_info_reg <= {22'd0, ret_resp};
      end else if (wr_pick) begin
        ev_code_reg <= wb_is_far ? `HIC_EC_FAR : `HIC_EC_MIG_WR;
        ev_info_reg <= {22'd0, wb_resp};
      end else if (mal_err_ev) begin
        ev_code_reg <= `HIC_EC_MALFORMED;
        ev_info_reg <= {21'd0, xs_reason};
      end
      err_valid <= ev_valid_reg;
      err_rec   <= {ev_code_reg, 8'd0, 1'b0, 1'b0, 2'b00, ev_page, 12'd0, ev_info_reg};
      err_drop  <= ev_drop_reg[ERR_DROP_W-1:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  assign copy_idle = !(|t_active) && !(|s_busy) && !(|wt_busy) && rq_empty && frq_empty &&
      pf_empty && !lc_valid && co_empty && !ca_valid && !ca_wait_reg;

endmodule
