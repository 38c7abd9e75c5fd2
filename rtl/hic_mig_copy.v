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
    output wire                               td_valid,
    output wire [                 TASK_W-1:0] td_task,
    output wire [                        2:0] td_status,
    output wire [              `HIC_CS_W-1:0] td_cs_status,
    output wire [       `HIC_BLOCK_LEN_W-1:0] td_cs_length,
    output wire [                DJ_JOBS-1:0] task_bad,

    // chunk allocation for compressor output
    output wire                  ca_valid,
    input  wire                  ca_ready,
    output wire [     CTX_W-1:0] ca_task,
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
    output wire                           ld_valid,
    output wire [              CTX_W-1:0] ld_ctx,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] ld_line,
    output wire                           ld_ok,

    // forwarded trigger lines
    output wire                   pf_valid,
    input  wire                   pf_ready,
    output wire [ `HIC_TAG_W-1:0] pf_tag,
    output wire [`HIC_DATA_W-1:0] pf_data,
    output wire [            1:0] pf_resp,

    // error lane
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    output wire [ERR_DROP_W-1:0] err_drop,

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
  localparam integer IdPadW = `HIC_SLOT_W - SlotW;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer AddrW = `HIC_LINE_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer IdxW = `HIC_IDX_W;
  localparam integer ListW = `HIC_E_SLOTS * `HIC_IDX_W;
  localparam integer ReadReserve = 18;
  localparam integer ReadQueueDepth = 8;
  localparam integer ClaimDepth = 16;
  localparam [4:0] ReadLimit = 5'd7;
  localparam [5:0] ClaimLimit = 6'd15;

  localparam [2:0] ModePromote = 3'd0;
  localparam [2:0] ModeDemote = 3'd2;
  localparam [2:0] ModeRead = 3'd5;
  localparam [2:0] ModeCancel = 3'd6;

  // address generator operations
  localparam [1:0] OpRead = 2'd0;
  localparam [1:0] OpDecompressed = 2'd1;
  localparam [1:0] OpClaimed = 2'd2;

  // consumers of a read
  localparam [1:0] UseDecomp = 2'd0;
  localparam [1:0] UseComp = 2'd1;
  localparam [1:0] UseCopy = 2'd2;

  wire [AddrW-1:0] mgd_line = {cfg_mgd_base, {LineW{1'b0}}};

  wire ts_fire = ts_valid && ts_ready;
  wire ts_start = ts_fire && (ts_mode != ModeCancel);

  assign ts_ready = 1'b1;

  // ----------------------------------------------------------------------------
  // Unit wiring
  // ----------------------------------------------------------------------------
  // task table
  wire [   Tasks-1:0] task_active;
  wire [   Tasks-1:0] t_urgent;
  wire [   Tasks-1:0] rd_want;
  wire [   Tasks-1:0] rd_grant;
  wire [   LineW-1:0] rd_line;
  wire [CONTEXTS-1:0] cl_want;
  wire [CONTEXTS-1:0] cl_grant;
  wire [   LineW-1:0] cl_line;
  wire                cl_redo;
  wire                xo_drop;
  wire                xo_trig_hit;
  wire                co_task_live;
  wire                go_is_far;
  wire                go_is_zero;
  wire                go_head_urgent;
  wire [         2:0] ag_mode;
  wire                ag_src_far;
  wire                ag_dst_far;
  wire                ag_src_chunks;
  wire                ag_dst_chunks;
  wire [         2:0] mq_chunks;
  wire                mq_nospace;
  wire [    IdxW-1:0] mq_chunk;
  wire                pf_full;
  wire                pf_empty;

  // line slots and buffer
  wire                any_free;
  wire [   SlotW-1:0] free_slot;
  wire [     SlotW:0] free_count;
  wire                dq_full;
  wire                cq_full;
  wire                yq_full;
  wire                kq_full;
  wire                ret_retry;
  wire                ret_fail;
  wire [   TaskW-1:0] ret_task;
  wire                rs_far_lookup;
  wire [   AddrW-1:0] rs_addr;
  wire                kq_empty;
  wire                kq_none;
  wire [   SlotW-1:0] kq_head;
  wire [   CTX_W-1:0] kq_task;
  wire [   LineW-1:0] kq_line;
  wire                mq_full;
  wire                mq_drop;
  wire [   CTX_W-1:0] mq_task;
  wire                ca_idle;
  wire                wf_from_queue;
  wire [   TaskW-1:0] wf_task;
  wire [   LineW-1:0] wf_line;
  wire [   AddrW-1:0] wf_addr;
  wire                wf_far;
  wire                wf_claimed;
  wire                wf_zero;
  wire [   DataW-1:0] buf_rdata;
  wire                yq_fail;
  wire                yq_fail_claimed;
  wire [   TaskW-1:0] yq_task;
  wire [   LineW-1:0] yq_line;
  wire                xf_fire;
  wire [   TaskW-1:0] xf_task;
  wire                cf_fire;
  wire [   TaskW-1:0] cf_task;
  wire                slots_idle;

  // write tags
  wire                wf_queue_ok;
  wire                wb_ok;
  wire                wb_fail;
  wire [   TaskW-1:0] wb_task;
  wire                wb_far;
  wire [         1:0] wb_resp;
  wire                tags_idle;

  // ----------------------------------------------------------------------------
  // Task RAMs: source and destination lists
  // ----------------------------------------------------------------------------
  wire                ag_fire;
  wire [   TaskW-1:0] ag_task;
  wire [   ListW-1:0] src_list;
  wire [   ListW-1:0] dst_list;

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
  // Read and claim queues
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

  // retries of failed reads
  wire             rr_pop;
  wire [SlotW-1:0] rr_head;
  wire             rr_empty;
  wire             rr_full;
  wire [  SlotW:0] rr_count;
  wire [SlotW-1:0] ret_slot;

  hic_fifo_ram #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_read_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ret_retry),
      .push_data(ret_slot),
      .full     (rr_full),
      .pop      (rr_pop),
      .pop_data (rr_head),
      .empty    (rr_empty),
      .count    (rr_count)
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

  wire [CTX_W-1:0] go_task = go_head[GoW-1:LineW];

  // ----------------------------------------------------------------------------
  // Buffer write port
  // ----------------------------------------------------------------------------
  // Read returns go first, then far returns, then engine outputs.
  wire fqr_take = (FAR_EN != 0) && fqr_valid && !grr_valid;
  wire xo_room = !grr_valid && !fqr_take && any_free && !kq_full && !(xo_trig_hit && pf_full);
  wire xo_take = xo_valid && !xo_drop && xo_room;
  wire co_room = !grr_valid && !fqr_take && !xo_valid && any_free && !mq_full;
  wire co_take;

  assign fqr_ready = fqr_take;
  assign xo_ready  = xo_drop || xo_room;
  assign co_ready  = !co_task_live || co_take;

  reg             buf_wen;
  reg [SlotW-1:0] buf_waddr;
  reg [DataW-1:0] buf_wdata;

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
  wire [Tasks-1:0] rd_pick_req;
  wire [TaskW-1:0] rd_task;
  wire             rd_found;

  hic_prio_enc #(
      .N      (Tasks),
      .W      (TaskW),
      .ONE_HOT(1)
  ) u_read_index (
      .in   (rd_grant),
      .found(rd_found),
      .index(rd_task)
  );

  reg ag_valid_reg;
  reg [1:0] ag_op_reg;
  reg [TaskW-1:0] ag_task_reg;
  reg [LineW-1:0] ag_line_reg;
  reg [SlotW-1:0] ag_slot_reg;
  reg ag_zero_reg;

  wire read_room = (free_count > ReadReserve[SlotW:0]);
  wire read_credit = ({1'b0, rq_count} + {4'd0, ag_valid_reg}) < ReadLimit;
  wire far_credit = ({1'b0, frq_count} + {4'd0, ag_valid_reg}) < ReadLimit;
  wire rd_ok = read_room && read_credit && !dq_full && !cq_full && !yq_full;

  // An urgent read goes ahead of a claimed copy line of background work,
  // except on every fourth such choice, so that copies keep their bound.
  reg [1:0] go_skips_reg;
  wire go_turn = (go_skips_reg == 2'd3);
  wire rd_ahead = (|(rd_pick_req & t_urgent)) && !go_empty && !go_head_urgent && !go_turn && rd_ok;

  // The picks are first formed as if no decompressed line arrived. A line
  // that arrives takes the generator, and the compressor output, which waits
  // for a cycle with no decompressed line, sees only the first form. This
  // keeps the decompressor's job number off the compressor's ready.
  wire go_can_idle = !go_empty && !rd_ahead &&
      (go_is_zero ? any_free : (read_room && (go_is_far ? far_credit : read_credit)));
  wire rd_can_idle = (|rd_want) && !go_can_idle && rd_ok;
  wire go_can = go_can_idle && !xo_take;
  wire rd_can = rd_can_idle && !xo_take;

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
  assign co_take = co_valid && co_task_live && co_room && !go_can_idle && !rd_can_idle;
  assign go_pop  = go_can;
  assign ag_fire = xo_take || go_can || rd_can;
  assign ag_task = xo_take ? xo_job : go_can ? {{PadW{1'b0}}, go_task} : rd_task;

  wire [LineW-1:0] ag_line = xo_take ? xo_line : go_can ? go_head[LineW-1:0] : rd_line;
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

  // Slots are allocated only by the address generator or an engine output.
  wire alloc = xo_take || co_take || (ag_fire && !xo_take);
  wire [TaskW-1:0] alloc_task = xo_take ? xo_job : co_take ? {{PadW{1'b0}}, co_ctx} : ag_task;
  wire [LineW-1:0] alloc_line = xo_take ? xo_line : co_take ? co_index : ag_line;

  // ----------------------------------------------------------------------------
  // Address generator, stage 1: form the addresses
  // ----------------------------------------------------------------------------
  wire [IdxW-1:0] src_chunk = src_list[ag_line_reg[LineW-1:3]*IdxW+:IdxW];
  wire [IdxW-1:0] dst_chunk = dst_list[ag_line_reg[LineW-1:3]*IdxW+:IdxW];
  wire [IdxW-1:0] src_frame = src_list[IdxW-1:0];
  wire [IdxW-1:0] dst_frame = dst_list[IdxW-1:0];

  wire [AddrW-1:0] src_chunk_addr = mgd_line + {3'b000, src_chunk, ag_line_reg[2:0]};
  wire [AddrW-1:0] dst_chunk_addr = mgd_line + {3'b000, dst_chunk, ag_line_reg[2:0]};
  wire [AddrW-1:0] src_frame_addr = ag_src_far ? {src_frame, ag_line_reg} :
      mgd_line + {src_frame, ag_line_reg};
  wire [AddrW-1:0] dst_frame_addr = ag_dst_far ? {dst_frame, ag_line_reg} :
      mgd_line + {dst_frame, ag_line_reg};
  wire [AddrW-1:0] ag_src_addr = ag_src_chunks ? src_chunk_addr : src_frame_addr;
  wire [AddrW-1:0] ag_dst_addr = ag_dst_chunks ? dst_chunk_addr : dst_frame_addr;

  wire ag_is_read = ag_valid_reg && (ag_op_reg != OpDecompressed) && !ag_zero_reg;
  wire [1:0] ag_use = ((ag_mode == ModePromote) || (ag_mode == ModeRead)) ? UseDecomp :
      (ag_mode == ModeDemote) ? UseComp : UseCopy;

  wire dq_push = ag_is_read && (ag_use == UseDecomp);
  wire cq_push = ag_is_read && (ag_use == UseComp);
  wire kq_push = ag_valid_reg && (ag_op_reg == OpDecompressed);
  wire yq_push = ag_valid_reg && (ag_zero_reg || (ag_is_read && (ag_use == UseCopy)));

  // ----------------------------------------------------------------------------
  // Read issue
  // ----------------------------------------------------------------------------
  // A retried read takes its address from the source address RAM, so it
  // waits a cycle in the retry stage before it joins its read queue.
  reg rs_valid_reg;
  reg [SlotW-1:0] rs_slot_reg;
  reg rs_far_reg;

  wire rs_push = rs_valid_reg && !ag_is_read && !(rs_far_reg ? frq_full : rq_full);
  assign rr_pop = !rr_empty && (!rs_valid_reg || rs_push);

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_valid_reg <= 1'b0;
      rs_slot_reg  <= {SlotW{1'b0}};
      rs_far_reg   <= 1'b0;
    end else begin
      if (rr_pop) begin
        rs_valid_reg <= 1'b1;
        rs_slot_reg  <= rr_head;
        rs_far_reg   <= rs_far_lookup;
      end else if (rs_push) begin
        rs_valid_reg <= 1'b0;
      end
    end
  end

  assign read_push = ag_is_read || rs_push;
  assign read_push_far = ag_is_read ? ag_src_far : rs_far_reg;
  assign read_push_data = ag_is_read ? {ag_slot_reg, ag_src_addr} : {rs_slot_reg, rs_addr};

  wire [SlotW-1:0] rq_slot = rq_head[ReadReqW-1:AddrW];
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
  assign rq_pop   = gr_valid && gr_ready;
  assign gw_strb  = {`HIC_STRB_W{1'b1}};

  // read returns
  wire ret_valid = grr_valid || fqr_take;
  wire [1:0] ret_resp = grr_valid ? grr_resp : fqr_resp;
  wire ret_far = !grr_valid;

  assign ret_slot = grr_valid ? grr_slot[SlotW-1:0] : fqr_slot[SlotW-1:0];

  // ----------------------------------------------------------------------------
  // Claims
  // ----------------------------------------------------------------------------
  // A claim of a line already in a slot never enters the go queue, so it is
  // not held back by it. Zero fills in that queue wait for a free slot, and
  // the slots may all hold decompressed lines that wait for their claims.
  wire lc_free = !lc_valid || lc_ready;
  wire claim_room = ({1'b0, co_count} + {1'b0, go_count} + {5'd0, lc_valid}) < ClaimLimit;
  wire slot_claim_room = ({1'b0, co_count} + {5'd0, lc_valid}) < ClaimLimit;
  wire lc_from_slot = lc_free && slot_claim_room && !kq_empty;
  wire lc_from_gen = lc_free && claim_room && kq_none && (|cl_want);
  wire [CONTEXTS-1:0] cl_pick_req;
  wire [CTX_W-1:0] cl_task;
  wire cl_found;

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

  hic_prio_enc #(
      .N      (CONTEXTS),
      .W      (CTX_W),
      .ONE_HOT(1)
  ) u_claim_index (
      .in   (cl_grant),
      .found(cl_found),
      .index(cl_task)
  );

  reg             lc_slot_valid_reg;
  reg [SlotW-1:0] lc_slot_reg;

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
        lc_ctx            <= kq_task;
        lc_line           <= kq_line;
        lc_redo           <= 1'b0;
        lc_slot_valid_reg <= 1'b1;
        lc_slot_reg       <= kq_head;
      end else if (lc_from_gen) begin
        lc_ctx            <= cl_task;
        lc_line           <= cl_line;
        lc_redo           <= cl_redo;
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
  wire             cr_go = lcr_valid && lcr_go;
  wire             cr_nogo = lcr_valid && !lcr_go;

  assign co_pop       = lcr_valid;
  assign go_push      = cr_go && !cr_has_slot;
  assign go_push_data = {lcr_ctx, lcr_line};

  // ----------------------------------------------------------------------------
  // Task table
  // ----------------------------------------------------------------------------
  hic_mig_copy_task #(
      .ERR_DROP_W(ERR_DROP_W),
      .CONTEXTS  (CONTEXTS),
      .TASKS     (TASKS),
      .DJ_JOBS   (DJ_JOBS),
      .CTX_W     (CTX_W),
      .TASK_W    (TASK_W)
  ) u_task (
      .clk          (clk),
      .rst_n        (rst_n),
      .ts_fire      (ts_fire),
      .ts_task      (ts_task),
      .ts_mode      (ts_mode),
      .ts_lines     (ts_lines),
      .ts_length    (ts_length),
      .ts_page      (ts_page),
      .ts_src_chunks(ts_src_chunks),
      .ts_dst_chunks(ts_dst_chunks),
      .ts_src_far   (ts_src_far),
      .ts_dst_far   (ts_dst_far),
      .ts_redo      (ts_redo),
      .ts_demand    (ts_demand),
      .ts_trig      (ts_trig),
      .ts_tag       (ts_tag),
      .ts_line      (ts_line),
      .ctx_waited   (ctx_waited),
      .td_valid     (td_valid),
      .td_task      (td_task),
      .td_status    (td_status),
      .td_cs_status (td_cs_status),
      .td_cs_length (td_cs_length),
      .task_bad     (task_bad),
      .task_active  (task_active),
      .task_urgent  (t_urgent),
      .rd_want      (rd_want),
      .rd_fire      (rd_can),
      .rd_grant     (rd_grant),
      .rd_line      (rd_line),
      .cl_want      (cl_want),
      .cl_fire      (lc_from_gen),
      .cl_grant     (cl_grant),
      .cl_line      (cl_line),
      .cl_redo      (cl_redo),
      .xo_valid     (xo_valid),
      .xo_ready     (xo_ready),
      .xo_take      (xo_take),
      .xo_job       (xo_job),
      .xo_line      (xo_line),
      .xo_data      (xo_data),
      .xo_drop      (xo_drop),
      .xo_trig_hit  (xo_trig_hit),
      .co_take      (co_take),
      .co_ctx       (co_ctx),
      .co_live      (co_task_live),
      .go_task      (go_task),
      .go_far       (go_is_far),
      .go_zero      (go_is_zero),
      .go_urgent    (go_head_urgent),
      .ag_task      (ag_task_reg),
      .ag_mode      (ag_mode),
      .ag_src_far   (ag_src_far),
      .ag_dst_far   (ag_dst_far),
      .ag_src_chunks(ag_src_chunks),
      .ag_dst_chunks(ag_dst_chunks),
      .mq_task      (mq_task),
      .mq_chunks    (mq_chunks),
      .mq_nospace   (mq_nospace),
      .mq_chunk     (mq_chunk),
      .cr_nogo      (cr_nogo),
      .cr_task      (lcr_ctx),
      .xf_fire      (xf_fire),
      .xf_task      (xf_task),
      .cf_fire      (cf_fire),
      .cf_task      (cf_task),
      .yq_fail      (yq_fail),
      .yq_task      (yq_task),
      .mq_drop      (mq_drop),
      .wb_ok        (wb_ok),
      .wb_fail      (wb_fail),
      .wb_task      (wb_task),
      .wb_far       (wb_far),
      .wb_resp      (wb_resp),
      .ret_fail     (ret_fail),
      .ret_task     (ret_task),
      .ret_far      (ret_far),
      .ret_resp     (ret_resp),
      .cn_valid     (cn_valid),
      .cn_ok        (cn_ok),
      .cn_index     (cn_index),
      .ca_task      (ca_task),
      .cj_valid     (cj_valid),
      .cj_ready     (cj_ready),
      .cj_ctx       (cj_ctx),
      .cs_valid     (cs_valid),
      .cs_ctx       (cs_ctx),
      .cs_status    (cs_status),
      .cs_length    (cs_length),
      .xj_valid     (xj_valid),
      .xj_ready     (xj_ready),
      .xj_job       (xj_job),
      .xj_length    (xj_length),
      .xj_demand    (xj_demand),
      .xj_spare     (xj_spare),
      .xs_valid     (xs_valid),
      .xs_job       (xs_job),
      .xs_ok        (xs_ok),
      .xs_reason    (xs_reason),
      .pf_valid     (pf_valid),
      .pf_ready     (pf_ready),
      .pf_tag       (pf_tag),
      .pf_data      (pf_data),
      .pf_resp      (pf_resp),
      .pf_full      (pf_full),
      .pf_empty     (pf_empty),
      .err_valid    (err_valid),
      .err_rec      (err_rec),
      .err_drop     (err_drop)
  );

  assign xj_urgent = t_urgent;

  // A demote that runs out of chunks keeps its compressor job and drops the
  // output, because only the final status tells an incompressible page from a
  // block, so no job is ever cancelled.
  assign cx_valid  = 1'b0;
  assign cx_ctx    = {CTX_W{1'b0}};

  // ----------------------------------------------------------------------------
  // Line slots and buffer
  // ----------------------------------------------------------------------------
  hic_mig_copy_line #(
      .CONTEXTS(CONTEXTS),
      .TASKS   (TASKS),
      .SLOTS   (SLOTS),
      .CTX_W   (CTX_W),
      .TASK_W  (TASK_W),
      .SLOT_W  (SlotW)
  ) u_line (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_mgd_base   (cfg_mgd_base),
      .any_free       (any_free),
      .free_slot      (free_slot),
      .free_count     (free_count),
      .alloc          (alloc),
      .alloc_task     (alloc_task),
      .alloc_line     (alloc_line),
      .alloc_rd_done  (xo_take || co_take || (go_can && go_is_zero)),
      .alloc_zero     (go_can && go_is_zero && !xo_take),
      .alloc_claimed  (xo_take || go_can),
      .alloc_demote   (co_take),
      .buf_wen        (buf_wen),
      .buf_waddr      (buf_waddr),
      .buf_wdata      (buf_wdata),
      .ag_valid       (ag_valid_reg),
      .ag_slot        (ag_slot_reg),
      .ag_src_addr    (ag_src_addr),
      .ag_dst_addr    (ag_dst_addr),
      .ag_src_far     (ag_src_far),
      .ag_dst_far     (ag_dst_far),
      .dq_push        (dq_push),
      .cq_push        (cq_push),
      .kq_push        (kq_push),
      .yq_push        (yq_push),
      .dq_full        (dq_full),
      .cq_full        (cq_full),
      .yq_full        (yq_full),
      .kq_full        (kq_full),
      .ret_valid      (ret_valid),
      .ret_slot       (ret_slot),
      .ret_error      (ret_valid && ret_resp[1]),
      .ret_retry      (ret_retry),
      .ret_fail       (ret_fail),
      .ret_task       (ret_task),
      .retry_read     (rr_pop),
      .retry_slot     (rr_head),
      .retry_far      (rs_far_lookup),
      .retry_addr     (rs_addr),
      .kq_pop         (lc_from_slot),
      .kq_empty       (kq_empty),
      .kq_none        (kq_none),
      .kq_head        (kq_head),
      .kq_task        (kq_task),
      .kq_line        (kq_line),
      .cr_go_slot     (cr_go && cr_has_slot),
      .cr_nogo_slot   (cr_nogo && cr_has_slot),
      .cr_slot        (cr_slot),
      .co_take        (co_take),
      .mq_full        (mq_full),
      .mq_drop        (mq_drop),
      .mq_task        (mq_task),
      .mq_chunks      (mq_chunks),
      .mq_nospace     (mq_nospace),
      .mq_chunk       (mq_chunk),
      .ca_valid       (ca_valid),
      .ca_ready       (ca_ready),
      .ca_task        (ca_task),
      .cn_valid       (cn_valid),
      .ca_idle        (ca_idle),
      .wf_queue_ok    (wf_queue_ok),
      .wf_from_queue  (wf_from_queue),
      .wf_task        (wf_task),
      .wf_line        (wf_line),
      .wf_addr        (wf_addr),
      .wf_far         (wf_far),
      .wf_claimed     (wf_claimed),
      .wf_zero        (wf_zero),
      .buf_rdata      (buf_rdata),
      .wb_final       (wb_ok || wb_fail),
      .yq_fail        (yq_fail),
      .yq_fail_claimed(yq_fail_claimed),
      .yq_task        (yq_task),
      .yq_line        (yq_line),
      .xf_fire        (xf_fire),
      .xf_task        (xf_task),
      .cf_fire        (cf_fire),
      .cf_task        (cf_task),
      .xi_valid       (xi_valid),
      .xi_ready       (xi_ready),
      .xi_job         (xi_job),
      .xi_data        (xi_data),
      .ci_valid       (ci_valid),
      .ci_ready       (ci_ready),
      .ci_ctx         (ci_ctx),
      .ci_data        (ci_data),
      .slots_idle     (slots_idle)
  );

  // ----------------------------------------------------------------------------
  // Write tags and responses
  // ----------------------------------------------------------------------------
  hic_mig_copy_write #(
      .FAR_EN  (FAR_EN),
      .CONTEXTS(CONTEXTS),
      .TASKS   (TASKS),
      .SLOTS   (SLOTS),
      .CTX_W   (CTX_W),
      .TASK_W  (TASK_W),
      .SLOT_W  (SlotW)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .wf_queue_ok    (wf_queue_ok),
      .wf_from_queue  (wf_from_queue),
      .wf_task        (wf_task),
      .wf_line        (wf_line),
      .wf_addr        (wf_addr),
      .wf_far         (wf_far),
      .wf_claimed     (wf_claimed),
      .wf_zero        (wf_zero),
      .buf_rdata      (buf_rdata),
      .gw_valid       (gw_valid),
      .gw_ready       (gw_ready),
      .gw_addr        (gw_addr),
      .gw_tag         (ws_tag),
      .gw_data        (gw_data),
      .gbr_valid      (gbr_valid),
      .gbr_tag        (gbr_slot[SlotW-1:0]),
      .gbr_resp       (gbr_resp),
      .frq_empty      (frq_empty),
      .frq_addr       (frq_head[AddrW-1:0]),
      .frq_slot       (frq_head[ReadReqW-1:AddrW]),
      .frq_pop        (frq_pop),
      .fq_valid       (fq_valid),
      .fq_ready       (fq_ready),
      .fq_write       (fq_write),
      .fq_addr        (fq_addr),
      .fq_tag         (far_slot),
      .fq_data        (fq_data),
      .fqb_valid      (fqb_valid),
      .fqb_tag        (fqb_slot[SlotW-1:0]),
      .fqb_resp       (fqb_resp),
      .wb_ok          (wb_ok),
      .wb_fail        (wb_fail),
      .wb_task        (wb_task),
      .wb_far         (wb_far),
      .wb_resp        (wb_resp),
      .yq_fail        (yq_fail),
      .yq_fail_claimed(yq_fail_claimed),
      .yq_ctx         (yq_task[CTX_W-1:0]),
      .yq_line        (yq_line),
      .ld_valid       (ld_valid),
      .ld_ctx         (ld_ctx),
      .ld_line        (ld_line),
      .ld_ok          (ld_ok),
      .tags_idle      (tags_idle)
  );

  // ----------------------------------------------------------------------------
  // Idle
  // ----------------------------------------------------------------------------
  assign copy_idle = !(|task_active) && slots_idle && tags_idle && rq_empty && frq_empty &&
      !rs_valid_reg && (rr_count == {(SlotW + 1) {1'b0}}) && pf_empty && !lc_valid && co_empty && ca_idle;

endmodule
