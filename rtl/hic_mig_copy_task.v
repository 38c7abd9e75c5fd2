// ============================================================================
// hic_mig_copy_task.v : copier task table, job starts and completions
// ============================================================================

`include "hic_defs.vh"

module hic_mig_copy_task #(
    parameter integer ERR_DROP_W = 3,
    parameter integer CONTEXTS   = `HIC_LK_ENTRIES,
    parameter integer TASKS      = 64,
    parameter integer DJ_JOBS    = 32,
    parameter integer CTX_W      = $clog2(CONTEXTS),
    parameter integer TASK_W     = $clog2(TASKS)
) (
    input wire clk,
    input wire rst_n,

    // task start and end
    input  wire                           ts_fire,
    input  wire [             TASK_W-1:0] ts_task,
    input  wire [                    2:0] ts_mode,
    input  wire [                    6:0] ts_lines,
    input  wire [   `HIC_BLOCK_LEN_W-1:0] ts_length,
    input  wire [        `HIC_PAGE_W-1:0] ts_page,
    input  wire                           ts_src_chunks,
    input  wire                           ts_dst_chunks,
    input  wire                           ts_src_far,
    input  wire                           ts_dst_far,
    input  wire                           ts_redo,
    input  wire                           ts_demand,
    input  wire                           ts_trig,
    input  wire [         `HIC_TAG_W-1:0] ts_tag,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] ts_line,
    input  wire [           CONTEXTS-1:0] ctx_waited,
    output reg                            td_valid,
    output reg  [             TASK_W-1:0] td_task,
    output reg  [                    2:0] td_status,
    output reg  [          `HIC_CS_W-1:0] td_cs_status,
    output reg  [   `HIC_BLOCK_LEN_W-1:0] td_cs_length,
    output wire [            DJ_JOBS-1:0] task_bad,
    output wire [              TASKS-1:0] task_active,
    output wire [              TASKS-1:0] task_urgent,

    // read picks
    output reg  [              TASKS-1:0] rd_want,
    input  wire                           rd_fire,
    input  wire [              TASKS-1:0] rd_grant,
    output reg  [`HIC_LINE_IN_PAGE_W-1:0] rd_line,

    // claim picks
    output reg  [           CONTEXTS-1:0] cl_want,
    input  wire                           cl_fire,
    input  wire [           CONTEXTS-1:0] cl_grant,
    output reg  [`HIC_LINE_IN_PAGE_W-1:0] cl_line,
    output reg                            cl_redo,

    // decompressor output lines
    input  wire                           xo_valid,
    input  wire                           xo_ready,
    input  wire                           xo_take,
    input  wire [             TASK_W-1:0] xo_job,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] xo_line,
    input  wire [        `HIC_DATA_W-1:0] xo_data,
    output wire                           xo_drop,
    output wire                           xo_trig_hit,

    // compressor output lines
    input  wire             co_take,
    input  wire [CTX_W-1:0] co_ctx,
    output wire             co_live,

    // claimed line lookup
    input  wire [CTX_W-1:0] go_task,
    output wire             go_far,
    output wire             go_zero,
    output wire             go_urgent,

    // address generator lookup
    input  wire [TASK_W-1:0] ag_task,
    output wire [       2:0] ag_mode,
    output wire              ag_src_far,
    output wire              ag_dst_far,
    output wire              ag_src_chunks,
    output wire              ag_dst_chunks,

    // demote output lookup
    input  wire [     CTX_W-1:0] mq_task,
    output wire [           2:0] mq_chunks,
    output wire                  mq_nospace,
    output wire [`HIC_IDX_W-1:0] mq_chunk,

    // line finishes
    input wire              cr_nogo,
    input wire [ CTX_W-1:0] cr_task,
    input wire              xf_fire,
    input wire [TASK_W-1:0] xf_task,
    input wire              cf_fire,
    input wire [TASK_W-1:0] cf_task,
    input wire              yq_fail,
    input wire [TASK_W-1:0] yq_task,
    input wire              mq_drop,
    input wire              wb_ok,
    input wire              wb_fail,
    input wire [TASK_W-1:0] wb_task,
    input wire              wb_far,
    input wire [       1:0] wb_resp,
    input wire              ret_fail,
    input wire [TASK_W-1:0] ret_task,
    input wire              ret_far,
    input wire [       1:0] ret_resp,

    // chunk allocation
    input wire                  cn_valid,
    input wire                  cn_ok,
    input wire [`HIC_IDX_W-1:0] cn_index,
    input wire [     CTX_W-1:0] ca_task,

    // engine jobs
    output wire                        cj_valid,
    input  wire                        cj_ready,
    output wire [           CTX_W-1:0] cj_ctx,
    input  wire                        cs_valid,
    input  wire [           CTX_W-1:0] cs_ctx,
    input  wire [       `HIC_CS_W-1:0] cs_status,
    input  wire [`HIC_BLOCK_LEN_W-1:0] cs_length,
    output wire                        xj_valid,
    input  wire                        xj_ready,
    output wire [          TASK_W-1:0] xj_job,
    output wire [`HIC_BLOCK_LEN_W-1:0] xj_length,
    output wire                        xj_demand,
    input  wire                        xj_spare,
    input  wire                        xs_valid,
    input  wire [          TASK_W-1:0] xs_job,
    input  wire                        xs_ok,
    input  wire [      `HIC_MAL_W-1:0] xs_reason,

    // forwarded trigger lines
    output wire                   pf_valid,
    input  wire                   pf_ready,
    output wire [ `HIC_TAG_W-1:0] pf_tag,
    output wire [`HIC_DATA_W-1:0] pf_data,
    output wire [            1:0] pf_resp,
    output wire                   pf_full,
    output wire                   pf_empty,

    // error lane
    output reg                  err_valid,
    output reg [`HIC_ERR_W-1:0] err_rec,
    output reg [ERR_DROP_W-1:0] err_drop
);

  // ----------------------------------------------------------------------------
  // Sizes and codes
  // ----------------------------------------------------------------------------
  localparam integer Tasks = TASKS;
  localparam integer Contexts = CONTEXTS;
  localparam integer TaskW = TASK_W;
  localparam integer PadW = TASK_W - CTX_W;
  localparam integer JobFirst = TASKS / 2;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer IdxW = `HIC_IDX_W;
  localparam integer LenW = `HIC_BLOCK_LEN_W;
  localparam integer PendW = 8;
  localparam integer StepW = 3;
  localparam [6:0] ClaimEnd = 7'd64;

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

  wire                  ts_start = ts_fire && (ts_mode != ModeCancel);
  wire                  ts_cancel = ts_fire && (ts_mode == ModeCancel);

  // ----------------------------------------------------------------------------
  // Task state
  // ----------------------------------------------------------------------------
  reg  [     Tasks-1:0] t_active;
  reg  [           2:0] t_mode                                         [   0:Tasks-1];
  reg  [           6:0] t_lines                                        [   0:Tasks-1];
  reg  [           6:0] t_rd_next                                      [   0:Tasks-1];
  reg  [           6:0] t_out_count                                    [   0:Tasks-1];
  reg  [           6:0] t_skip                                         [   0:Tasks-1];
  reg  [     PendW-1:0] t_pending                                      [   0:Tasks-1];
  reg  [      LenW-1:0] t_length                                       [   0:Tasks-1];
  reg  [     Tasks-1:0] t_rd_left;
  reg  [     Tasks-1:0] t_rd_en;
  reg  [     Tasks-1:0] t_job_pend;
  reg  [     Tasks-1:0] t_job_done;
  reg  [     Tasks-1:0] t_demand;
  reg  [     Tasks-1:0] t_redo;
  reg  [     Tasks-1:0] t_src_chunks;
  reg  [     Tasks-1:0] t_dst_chunks;
  reg  [     Tasks-1:0] t_src_far;
  reg  [     Tasks-1:0] t_dst_far;
  reg  [     Tasks-1:0] t_mal_retry;
  reg  [     Tasks-1:0] t_malformed;
  reg  [     Tasks-1:0] t_bad;
  reg  [     Tasks-1:0] t_werr;
  reg  [     Tasks-1:0] t_cancel;
  reg  [     Tasks-1:0] t_trig;
  reg  [`HIC_TAG_W-1:0] t_trig_tag                                     [   0:Tasks-1];
  reg  [     LineW-1:0] t_trig_line                                    [   0:Tasks-1];

  // Only context tasks copy, zero-fill or demote, so their fields are kept
  // for the contexts alone.
  reg  [           6:0] c_claim_next                                   [0:Contexts-1];
  reg  [  Contexts-1:0] c_nospace;
  reg  [ `HIC_CS_W-1:0] c_cs_status                                    [0:Contexts-1];
  reg  [           2:0] c_chunks                                       [0:Contexts-1];
  reg  [      IdxW-1:0] c_cur_chunk                                    [0:Contexts-1];

  assign task_bad    = t_bad[JobFirst+:DJ_JOBS];
  assign task_active = t_active;

  // Urgent work: demand promotes, decompress-only jobs and every migration
  // that host requests are held on right now. The held contexts only order
  // the picks, so they are registered to keep the lock unit's output off the
  // read, claim and job picks.
  reg [CONTEXTS-1:0] waited_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      waited_reg <= {CONTEXTS{1'b0}};
    end else begin
      waited_reg <= ctx_waited;
    end
  end

  wire [Tasks-1:0] t_urgent = t_demand | {{(Tasks - CONTEXTS) {1'b0}}, waited_reg};
  assign task_urgent = t_urgent;

  // ----------------------------------------------------------------------------
  // Pick requests
  // ----------------------------------------------------------------------------
  always @(*) begin : b_want
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      rd_want[i] = t_active[i] && t_rd_en[i] && t_rd_left[i] && (t_mode[i] != ModeCopy) &&
          (t_mode[i] != ModeZero);
    end
    for (i = 0; i < Contexts; i = i + 1) begin
      cl_want[i] = t_active[i] && !t_job_pend[i] && !t_bad[i] && !t_werr[i] &&
          ((t_mode[i] == ModeCopy) || (t_mode[i] == ModeZero)) && (c_claim_next[i] < ClaimEnd);
    end
  end

  // line of the granted task, taken straight from the one-hot grant
  always @(*) begin : b_pick_lines
    integer i;
    rd_line = {LineW{1'b0}};
    cl_line = {LineW{1'b0}};
    cl_redo = 1'b0;
    for (i = 0; i < Tasks; i = i + 1) begin
      rd_line = rd_line | (t_rd_next[i][LineW-1:0] & {LineW{rd_grant[i]}});
    end
    for (i = 0; i < Contexts; i = i + 1) begin
      cl_line = cl_line | (c_claim_next[i][LineW-1:0] & {LineW{cl_grant[i]}});
      cl_redo = cl_redo | (t_redo[i] && cl_grant[i]);
    end
  end

  // ----------------------------------------------------------------------------
  // Lookups
  // ----------------------------------------------------------------------------
  wire [TaskW-1:0] co_task = {{PadW{1'b0}}, co_ctx};
  wire [TaskW-1:0] go_task_full = {{PadW{1'b0}}, go_task};
  wire [TaskW-1:0] cs_task = {{PadW{1'b0}}, cs_ctx};

  // A decompressor job gives its lines in order from line 0, so the next
  // line of a live task is its output count, and each task forms its drop and
  // trigger answers from its own state. The job then selects one bit of
  // each, and the engine's output line stays off xo_ready.
  reg [Tasks-1:0] xo_drop_task;
  reg [Tasks-1:0] xo_trig_task;

  always @(*) begin : b_xo_task
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      xo_drop_task[i] = !(t_active[i] && (t_mode[i] == ModePromote)) || t_bad[i] || t_werr[i] ||
          (t_out_count[i] < t_skip[i]);
      xo_trig_task[i] = t_trig[i] && ({1'b0, t_trig_line[i]} == t_out_count[i]);
    end
  end

  wire [Tasks-1:0] xo_job_hot = {{(Tasks - 1) {1'b0}}, 1'b1} << xo_job;
  wire xo_live = t_active[xo_job] && (t_mode[xo_job] == ModePromote);
  assign xo_drop     = |(xo_drop_task & xo_job_hot);
  assign xo_trig_hit = |(xo_trig_task & xo_job_hot);

  assign co_live = t_active[co_task] && (t_mode[co_task] == ModeDemote) && !c_nospace[co_ctx];

  assign go_far = t_src_far[go_task_full];
  assign go_zero = (t_mode[go_task_full] == ModeZero);
  assign go_urgent = t_urgent[go_task_full];

  assign ag_mode = t_mode[ag_task];
  assign ag_src_far = t_src_far[ag_task];
  assign ag_dst_far = t_dst_far[ag_task];
  assign ag_src_chunks = t_src_chunks[ag_task];
  assign ag_dst_chunks = t_dst_chunks[ag_task];

  assign mq_chunks = c_chunks[mq_task];
  assign mq_nospace = c_nospace[mq_task];
  assign mq_chunk = c_cur_chunk[mq_task];

  // ----------------------------------------------------------------------------
  // Job starts
  // ----------------------------------------------------------------------------
  reg [Tasks-1:0] xj_want;
  reg [Contexts-1:0] cj_want;

  always @(*) begin : b_job_want
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      xj_want[i] = t_active[i] && t_job_pend[i] &&
          ((t_mode[i] == ModePromote) || (t_mode[i] == ModeRead));
    end
    for (i = 0; i < Contexts; i = i + 1) begin
      cj_want[i] = t_active[i] && t_job_pend[i] && (t_mode[i] == ModeDemote);
    end
  end

  wire [   Tasks-1:0] xj_pick_req;
  wire [   Tasks-1:0] xj_grant;
  wire [Contexts-1:0] cj_grant;
  wire [   TaskW-1:0] xj_pick;
  wire [   CTX_W-1:0] cj_pick;
  wire                xj_pick_found;
  wire                cj_pick_found;
  reg                 xj_valid_reg;
  reg  [   TaskW-1:0] xj_job_reg;
  reg                 xj_demand_reg;
  reg                 cj_valid_reg;
  reg  [   CTX_W-1:0] cj_ctx_reg;

  hic_prio_enc #(
      .N      (Tasks),
      .W      (TaskW),
      .ONE_HOT(1)
  ) u_xj_index (
      .in   (xj_grant),
      .found(xj_pick_found),
      .index(xj_pick)
  );

  hic_prio_enc #(
      .N      (Contexts),
      .W      (CTX_W),
      .ONE_HOT(1)
  ) u_cj_index (
      .in   (cj_grant),
      .found(cj_pick_found),
      .index(cj_pick)
  );

  // A demote task is cancelled until its compressor job starts. An offer
  // that no engine has taken is withdrawn, so a host write that aborted the
  // demote does not wait for a busy compressor.
  wire xj_fire = xj_valid && xj_ready;
  wire cj_fire = cj_valid && cj_ready;

  // A background job that wins its turn against urgent jobs is offered as a
  // demand job, so it takes the next free engine and demand jobs cannot hold
  // it off. Without an urgent job asking, a background job is offered only
  // while two engines are free, so it never waits in the start register
  // ahead of an urgent job that asks later. The spare flag is taken from the
  // previous cycle to keep the decompressor input off the job pick. Engines
  // are only taken by a start from this register, so a flag sampled in a
  // cycle without a start still holds.
  reg  xj_spare_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      xj_spare_reg <= 1'b0;
    end else begin
      xj_spare_reg <= xj_spare && !xj_fire;
    end
  end

  wire xj_urgent_asks = |(xj_want & t_urgent);
  wire xj_background_offer = |(xj_pick_req & ~t_urgent);
  wire xj_load = !xj_valid_reg && (|xj_want) &&
      (!xj_background_offer || xj_urgent_asks || xj_spare_reg);
  wire cj_load = !cj_valid_reg && (|cj_want);

  reg [Tasks-1:0] cancel_ok;

  always @(*) begin : b_cancel_ok
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      cancel_ok[i] = t_active[i] && t_job_pend[i] && (t_mode[i] == ModeDemote) &&
          !(cj_fire && ({{PadW{1'b0}}, cj_ctx_reg} == i[TaskW-1:0]));
    end
  end

  wire cj_withdraw = ts_cancel && cj_valid_reg && !cj_ready &&
      ({{PadW{1'b0}}, cj_ctx_reg} == ts_task);
  wire cj_load_cancel = ts_cancel && ({{PadW{1'b0}}, cj_pick} == ts_task);

  hic_mig_share #(
      .N(Tasks)
  ) u_xj_share (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (xj_want),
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
      .N(Contexts)
  ) u_cj_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cj_want),
      .advance(cj_load),
      .grant  (cj_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      xj_valid_reg  <= 1'b0;
      xj_job_reg    <= {TaskW{1'b0}};
      xj_demand_reg <= 1'b0;
      cj_valid_reg  <= 1'b0;
      cj_ctx_reg    <= {CTX_W{1'b0}};
    end else begin
      if (xj_load) begin
        xj_valid_reg  <= 1'b1;
        xj_job_reg    <= xj_pick;
        xj_demand_reg <= !xj_background_offer || xj_urgent_asks;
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
        ModeZero, ModeCopy: begin
          if (i < Contexts) begin
            done_want[i] = done_want[i] && ((c_claim_next[i] == ClaimEnd) || t_bad[i] || t_werr[i]);
          end else begin
            done_want[i] = done_want[i] && (t_bad[i] || t_werr[i]);
          end
        end
        default: done_want[i] = done_want[i] && !t_rd_left[i];
      endcase
    end
  end

  // a failed promote answers its trigger with SLVERR on the way out
  wire [Tasks-1:0] done_grant;
  wire [TaskW-1:0] done_task;
  wire             done_found;

  hic_prio_enc #(
      .N      (Tasks),
      .W      (TaskW),
      .ONE_HOT(1)
  ) u_done_index (
      .in   (done_grant),
      .found(done_found),
      .index(done_task)
  );

  wire done_is_ctx = ({1'b0, done_task} < Contexts[TaskW:0]);
  wire [CTX_W-1:0] done_ctx = done_task[CTX_W-1:0];
  wire done_nospace = done_is_ctx && c_nospace[done_ctx];
  wire done_failed = t_bad[done_task] || t_werr[done_task] || t_malformed[done_task] ||
      done_nospace || t_cancel[done_task];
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
      td_cs_length <= {LenW{1'b0}};
    end else begin
      td_valid <= done_fire;
      if (done_fire) begin
        td_task <= done_task;
        td_status    <= t_cancel[done_task] ? StatusCancelled :
                        done_nospace ? StatusNoSpace :
                        t_bad[done_task] ? StatusReadError :
                        t_werr[done_task] ? StatusWriteError :
                        t_malformed[done_task] ? StatusMalformed : StatusOk;
        td_cs_status <= done_is_ctx ? c_cs_status[done_ctx] : `HIC_CS_BLOCK;
        td_cs_length <= t_length[done_task];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Forwarded trigger lines
  // ----------------------------------------------------------------------------
  localparam integer ForwardW = `HIC_TAG_W + 2 + DataW;
  wire [ForwardW-1:0] pf_head;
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
  // Pending lines per task
  // ----------------------------------------------------------------------------
  // Every step is a one-hot vector over the tasks, so a pick's grant adds to
  // the count without being encoded and compared first.
  wire [Tasks-1:0] one = {{(Tasks - 1) {1'b0}}, 1'b1};
  wire [Tasks-1:0] step_claim = cl_fire ? {{(Tasks - Contexts) {1'b0}}, cl_grant} : {Tasks{1'b0}};
  wire [Tasks-1:0] step_read = rd_fire ? rd_grant : {Tasks{1'b0}};
  wire [Tasks-1:0] step_decomp_out = xo_take ? (one << xo_job) : {Tasks{1'b0}};
  wire [Tasks-1:0] step_comp_out = co_take ? (one << co_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] step_nogo = cr_nogo ? (one << {{PadW{1'b0}}, cr_task}) : {Tasks{1'b0}};
  wire [Tasks-1:0] step_decomp_in = xf_fire ? (one << xf_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] step_comp_in = cf_fire ? (one << cf_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] step_copy_fail = yq_fail ? (one << yq_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] step_write = (wb_ok || wb_fail) ? (one << wb_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] step_drop = mq_drop ? (one << {{PadW{1'b0}}, mq_task}) : {Tasks{1'b0}};

  reg [StepW-1:0] inc[0:Tasks-1];
  reg [StepW-1:0] dec[0:Tasks-1];

  always @(*) begin : b_pending_step
    integer i;
    for (i = 0; i < Tasks; i = i + 1) begin
      inc[i] = {2'b00, step_claim[i]} + {2'b00, step_read[i]} + {2'b00, step_decomp_out[i]} +
          {2'b00, step_comp_out[i]};
      dec[i] = {2'b00, step_nogo[i]} + {2'b00, step_decomp_in[i]} + {2'b00, step_comp_in[i]} +
          {2'b00, step_copy_fail[i]} + {2'b00, step_write[i]} + {2'b00, step_drop[i]};
    end
  end

  // ----------------------------------------------------------------------------
  // Task state update
  // ----------------------------------------------------------------------------
  wire xs_here = xs_valid && t_active[xs_job] &&
      ((t_mode[xs_job] == ModePromote) || (t_mode[xs_job] == ModeRead));
  wire cs_here = cs_valid && t_active[cs_task] && (t_mode[cs_task] == ModeDemote);
  wire mal_final = xs_here && !xs_ok && !t_bad[xs_job] && t_mal_retry[xs_job];
  wire mal_restart = xs_here && !xs_ok && !t_bad[xs_job] && !t_mal_retry[xs_job];
  wire [Tasks-1:0] start_hit = ts_start ? (one << ts_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] cancel_hit = ts_cancel ? (one << ts_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] done_hit = done_fire ? done_grant : {Tasks{1'b0}};
  wire [Tasks-1:0] out_hit = (xo_valid && xo_ready && xo_live) ? (one << xo_job) : {Tasks{1'b0}};
  wire [Tasks-1:0] job_hit = (xj_fire ? (one << xj_job) : {Tasks{1'b0}}) |
      (cj_fire ? (one << {{PadW{1'b0}}, cj_ctx}) : {Tasks{1'b0}});
  wire [Tasks-1:0] xs_hit = xs_here ? (one << xs_job) : {Tasks{1'b0}};
  wire [Tasks-1:0] cs_hit = cs_here ? (one << cs_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] bad_hit = ret_fail ? (one << ret_task) : {Tasks{1'b0}};
  wire [Tasks-1:0] werr_hit = wb_fail ? (one << wb_task) : {Tasks{1'b0}};

  always @(posedge clk) begin : b_tasks
    integer i;
    if (!rst_n) begin
      t_active    <= {Tasks{1'b0}};
      t_rd_left   <= {Tasks{1'b0}};
      t_rd_en     <= {Tasks{1'b0}};
      t_job_pend  <= {Tasks{1'b0}};
      t_job_done  <= {Tasks{1'b0}};
      t_demand    <= {Tasks{1'b0}};
      t_redo      <= {Tasks{1'b0}};
      t_mal_retry <= {Tasks{1'b0}};
      t_malformed <= {Tasks{1'b0}};
      t_bad       <= {Tasks{1'b0}};
      t_werr      <= {Tasks{1'b0}};
      t_cancel    <= {Tasks{1'b0}};
      t_trig      <= {Tasks{1'b0}};
      for (i = 0; i < Tasks; i = i + 1) begin
        t_pending[i]   <= {PendW{1'b0}};
        t_rd_next[i]   <= 7'd0;
        t_out_count[i] <= 7'd0;
        t_skip[i]      <= 7'd0;
        t_mode[i]      <= ModeRead;
      end
    end else begin
      for (i = 0; i < Tasks; i = i + 1) begin
        t_pending[i] <= t_pending[i] + {{(PendW - StepW) {1'b0}}, inc[i]} -
            {{(PendW - StepW) {1'b0}}, dec[i]};

        if (start_hit[i]) begin
          t_active[i] <= 1'b1;
          t_mode[i] <= ts_mode;
          t_lines[i] <= ts_lines;
          t_length[i] <= ts_length;
          t_rd_next[i] <= 7'd0;
          t_rd_left[i] <= (ts_lines != 7'd0);
          t_out_count[i] <= 7'd0;
          t_skip[i] <= 7'd0;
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
          t_cancel[i] <= 1'b0;
          t_trig[i] <= ts_trig;
          t_trig_tag[i] <= ts_tag;
          t_trig_line[i] <= ts_line;
        end else begin
          if (done_hit[i]) begin
            t_active[i] <= 1'b0;
            if (done_trig_err) begin
              t_trig[i] <= 1'b0;
            end
          end
          if (step_read[i]) begin
            t_rd_next[i] <= t_rd_next[i] + 7'd1;
            t_rd_left[i] <= ((t_rd_next[i] + 7'd1) != t_lines[i]);
          end
          if (out_hit[i]) begin
            t_out_count[i] <= {1'b0, xo_line} + 7'd1;
            if (xo_take && xo_trig_hit) begin
              t_trig[i] <= 1'b0;
            end
          end
          if (job_hit[i]) begin
            t_job_pend[i] <= 1'b0;
            t_rd_en[i]    <= 1'b1;
          end
          if (cancel_hit[i] && cancel_ok[i]) begin
            t_job_pend[i] <= 1'b0;
            t_job_done[i] <= 1'b1;
            t_cancel[i]   <= 1'b1;
          end
          if (xs_hit[i]) begin
            if (mal_restart) begin
              t_mal_retry[i] <= 1'b1;
              t_job_pend[i]  <= 1'b1;
              t_rd_en[i]     <= 1'b0;
              t_rd_next[i]   <= 7'd0;
              t_rd_left[i]   <= (t_lines[i] != 7'd0);
              t_skip[i]      <= (t_out_count[i] > t_skip[i]) ? t_out_count[i] : t_skip[i];
              t_out_count[i] <= 7'd0;
            end else begin
              t_job_done[i]  <= 1'b1;
              t_malformed[i] <= mal_final;
            end
          end
          if (cs_hit[i]) begin
            t_job_done[i] <= 1'b1;
            t_length[i]   <= cs_length;
          end
          if (bad_hit[i]) begin
            t_bad[i] <= 1'b1;
          end
          if (werr_hit[i]) begin
            t_werr[i] <= 1'b1;
          end
        end
      end
    end
  end

  // context fields: claims and chunks of demotes
  always @(posedge clk) begin : b_contexts
    integer i;
    if (!rst_n) begin
      c_nospace <= {Contexts{1'b0}};
      for (i = 0; i < Contexts; i = i + 1) begin
        c_claim_next[i] <= 7'd0;
        c_chunks[i]     <= 3'd0;
      end
    end else begin
      for (i = 0; i < Contexts; i = i + 1) begin
        if (start_hit[i]) begin
          c_claim_next[i] <= 7'd0;
          c_chunks[i]     <= 3'd0;
          c_nospace[i]    <= 1'b0;
          c_cs_status[i]  <= `HIC_CS_BLOCK;
        end else begin
          if (step_claim[i]) begin
            c_claim_next[i] <= c_claim_next[i] + 7'd1;
          end
          if (cs_hit[i]) begin
            c_cs_status[i] <= cs_status;
          end
          if (cn_valid && (ca_task == i[CTX_W-1:0])) begin
            if (cn_ok) begin
              c_chunks[i]    <= c_chunks[i] + 3'd1;
              c_cur_chunk[i] <= cn_index;
            end else begin
              c_nospace[i] <= 1'b1;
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
  wire                   wr_err_ev = wb_fail;
  wire                   mal_err_ev = mal_final;
  wire [            2:0] err_events = {2'b00, rd_err_ev} + {2'b00, wr_err_ev} + {2'b00, mal_err_ev};

  reg                    ev_valid_reg;
  reg  [            7:0] ev_code_reg;
  reg  [           23:0] ev_info_reg;
  reg  [            2:0] ev_drop_reg;
  wire [`HIC_PAGE_W-1:0] ev_page;

  // The interrupt logic sees only the record passed on, so a record whose
  // code raises ERROR goes ahead of the others of its cycle.
  wire                   rd_raises = rd_err_ev && ret_far;
  wire                   wr_raises = wr_err_ev && wb_far;
  wire                   any_raises = rd_raises || wr_raises || mal_err_ev;
  wire                   rd_pick = any_raises ? rd_raises : rd_err_ev;
  wire                   wr_pick = !rd_pick && (any_raises ? wr_raises : wr_err_ev);
  wire [      TaskW-1:0] ev_task = rd_pick ? ret_task : wr_pick ? wb_task : xs_job;

  // The page is read only for an error record, so it sits in a register file
  // macro rather than in flops.
  hic_ram_1r1w #(
      .WIDTH     (`HIC_PAGE_W),
      .DEPTH     (Tasks),
      .FLOP_LIMIT(0)
  ) u_page_ram (
      .clk  (clk),
      .wen  (ts_start),
      .waddr(ts_task),
      .wdata(ts_page),
      .ren  (err_events != 3'd0),
      .raddr(ev_task),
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
        ev_code_reg <= ret_far ? `HIC_EC_FAR : `HIC_EC_MIG_RD;
        ev_info_reg <= {22'd0, ret_resp};
      end else if (wr_pick) begin
        ev_code_reg <= wb_far ? `HIC_EC_FAR : `HIC_EC_MIG_WR;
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

endmodule
