// ============================================================================
// hic_mig_dj.v : decompress-only read jobs
// ============================================================================

`include "hic_defs.vh"

module hic_mig_dj #(
    parameter integer JOBS   = 32,
    parameter integer TASK_W = `HIC_JOB_W
) (
    input wire clk,
    input wire rst_n,

    // requests from the lock table
    input  wire                           dj_valid,
    output wire                           dj_ready,
    input  wire [        `HIC_PAGE_W-1:0] dj_page,
    input  wire [     `HIC_PAYLOAD_W-1:0] dj_entry,
    input  wire [         `HIC_TAG_W-1:0] dj_tag,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] dj_line,

    // copier read tasks
    output reg                                ts_valid,
    input  wire                               ts_ready,
    output reg  [                 TASK_W-1:0] ts_task,
    output wire [                        6:0] ts_lines,
    output wire [       `HIC_BLOCK_LEN_W-1:0] ts_length,
    output wire [`HIC_E_SLOTS*`HIC_IDX_W-1:0] ts_src,
    output wire [            `HIC_PAGE_W-1:0] ts_page,
    input  wire                               td_valid,
    input  wire [                 TASK_W-2:0] td_job,
    input  wire [                   JOBS-1:0] job_bad,

    // decompressor output of these jobs
    input  wire                           xo_valid,
    output wire                           xo_ready,
    input  wire [             TASK_W-2:0] xo_job,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] xo_line,
    input  wire [        `HIC_DATA_W-1:0] xo_data,

    // forwarded lines
    output wire                   fv_valid,
    input  wire                   fv_ready,
    output wire [ `HIC_TAG_W-1:0] fv_tag,
    output wire [`HIC_DATA_W-1:0] fv_data,
    output wire [            1:0] fv_resp,

    output wire dj_idle
);

  localparam integer Jobs = JOBS;
  localparam integer JobW = $clog2(JOBS);
  localparam integer IdW = TASK_W - 1;
  localparam integer SlotW = `HIC_SLOT_W;
  localparam integer Tags = 2 * `HIC_RD_SLOTS;
  localparam integer TagIndexW = SlotW + 1;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer EntryW = `HIC_PAYLOAD_W;
  localparam integer ListW = `HIC_E_SLOTS * `HIC_IDX_W;
  localparam integer DataW = `HIC_DATA_W;
  localparam integer IdxW = `HIC_IDX_W;
  localparam integer NextW = LineW + 1;

  localparam [1:0] JobFree = 2'd0;
  localparam [1:0] JobStart = 2'd1;
  localparam [1:0] JobRun = 2'd2;
  localparam [1:0] JobDrain = 2'd3;


  reg  [      1:0] job_state [0:Jobs-1];
  reg  [  PageW-1:0] job_page  [0:Jobs-1];
  reg  [   IdxW-1:0] job_chunk [0:Jobs-1];
  reg  [  NextW-1:0] job_next  [0:Jobs-1];

  // Requests are kept by host tag, each with its job and line. A read tag is
  // in flight at most once, so the lines of one read can all join one job.
  reg  [   Tags-1:0] tag_valid;
  reg  [   JobW-1:0] tag_job   [0:Tags-1];
  reg  [  LineW-1:0] tag_line  [0:Tags-1];

  wire [TagIndexW-1:0] dj_index = {dj_tag[`HIC_TAG_PORT], dj_tag[`HIC_TAG_SLOT]};

  // the write bit of a read tag is always clear
  wire unused_tag_write = dj_tag[`HIC_TAG_WRITE];

  // ----------------------------------------------------------------------------
  // Merge into a queued job, or a running one that has not yet passed the
  // line, or open a new one
  // ----------------------------------------------------------------------------
  // A job is matched by its first chunk, which names the page and the block,
  // because a chunk is not reused while a job that reads it is in flight. A
  // running job takes only a line after the next one it will produce, so a
  // line leaving the decompressor in the same cycle is never missed.
  wire [      IdxW-1:0] dj_chunk = dj_entry[`HIC_E_SLOT0];
  reg  [      Jobs-1:0] merge_hit;
  reg  [      Jobs-1:0] free_vec;
  always @(*) begin : b_merge_hit
    integer j;
    for (j = 0; j < Jobs; j = j + 1) begin
      merge_hit[j] = (job_chunk[j] == dj_chunk) &&
          ((job_state[j] == JobStart) ||
           ((job_state[j] == JobRun) && ({1'b0, dj_line} > job_next[j])));
      free_vec[j] = (job_state[j] == JobFree);
    end
  end

  wire [Jobs-1:0] merge_prefix;
  wire [Jobs-1:0] free_prefix;
  hic_prefix_or #(
      .N(Jobs)
  ) u_merge_prefix (
      .in (merge_hit),
      .out(merge_prefix)
  );
  hic_prefix_or #(
      .N(Jobs)
  ) u_free_prefix (
      .in (free_vec),
      .out(free_prefix)
  );
  wire [Jobs-1:0] merge_onehot = merge_prefix & ~(merge_prefix << 1);
  wire [Jobs-1:0] free_onehot = free_prefix & ~(free_prefix << 1);

  reg  [JobW-1:0] merge_job;
  reg  [JobW-1:0] new_job;
  always @(*) begin : b_merge_job
    integer j;
    merge_job = {JobW{1'b0}};
    new_job   = {JobW{1'b0}};
    for (j = 0; j < Jobs; j = j + 1) begin
      if (merge_onehot[j]) begin
        merge_job = j[JobW-1:0];
      end
      if (free_onehot[j]) begin
        new_job = j[JobW-1:0];
      end
    end
  end

  wire do_merge = dj_valid && (|merge_hit);
  wire do_open = dj_valid && !(|merge_hit) && (|free_vec);
  assign dj_ready = (|merge_hit) || (|free_vec);

  // ----------------------------------------------------------------------------
  // Entry RAM and task start
  // ----------------------------------------------------------------------------
  reg  [  Jobs-1:0] start_want;
  wire [  Jobs-1:0] start_grant;
  reg  [  JobW-1:0] start_pick;
  reg               start_read_reg;
  wire [EntryW-1:0] entry;

  always @(*) begin : b_start_pick
    integer j;
    start_pick = {JobW{1'b0}};
    for (j = 0; j < Jobs; j = j + 1) begin
      start_want[j] = (job_state[j] == JobStart);
      if (start_grant[j]) begin
        start_pick = j[JobW-1:0];
      end
    end
  end

  wire start_fire = (|start_want) && !ts_valid && !start_read_reg;

  // job number on the task port
  wire [IdW-1:0] start_id;

  generate
    if (IdW > JobW) begin : g_id_pad
      assign start_id = {{(IdW - JobW) {1'b0}}, start_pick};
    end else begin : g_id_full
      assign start_id = start_pick;
    end
  endgenerate

  hic_rr_arb #(
      .N(Jobs)
  ) u_start_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (start_want),
      .advance(start_fire),
      .grant  (start_grant)
  );

  hic_ram_1r1w #(
      .WIDTH(EntryW),
      .DEPTH(Jobs)
  ) u_entry_ram (
      .clk  (clk),
      .wen  (do_open),
      .waddr(new_job),
      .wdata(dj_entry),
      .ren  (start_fire),
      .raddr(start_pick),
      .rdata(entry)
  );

  wire [11:0] length = entry[`HIC_E_LENGTH];
  assign ts_lines  = {1'b0, length[11:6]} + {6'd0, (length[5:0] != 6'd0)};
  assign ts_length = length;
  assign ts_src    = entry[`HIC_E_SLOT_LSB+:ListW];
  assign ts_page   = job_page[ts_task[JobW-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      ts_valid       <= 1'b0;
      ts_task        <= {TASK_W{1'b0}};
      start_read_reg <= 1'b0;
    end else begin
      start_read_reg <= start_fire;
      if (start_read_reg) begin
        ts_valid <= 1'b1;
      end else if (ts_ready) begin
        ts_valid <= 1'b0;
      end
      if (start_fire) begin
        ts_task <= {1'b1, start_id};
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Output lines: forward each requested line, one request a cycle
  // ----------------------------------------------------------------------------
  wire [JobW-1:0] out_job = xo_job[JobW-1:0];
  reg  [Tags-1:0] line_match;
  always @(*) begin : b_line_match
    integer t;
    for (t = 0; t < Tags; t = t + 1) begin
      line_match[t] = tag_valid[t] && (tag_job[t] == out_job) && (tag_line[t] == xo_line);
    end
  end

  wire [     Tags-1:0] match_prefix;
  wire [TagIndexW-1:0] match_index;
  wire                 match_any;
  hic_prefix_or #(
      .N(Tags)
  ) u_match_prefix (
      .in (line_match),
      .out(match_prefix)
  );
  wire [Tags-1:0] match_first = match_prefix & ~(match_prefix << 1);
  wire match_more = |(line_match & ~match_first);

  hic_prio_enc #(
      .N      (Tags),
      .W      (TagIndexW),
      .ONE_HOT(1)
  ) u_match_index (
      .in   (match_first),
      .found(match_any),
      .index(match_index)
  );

  // drain answers the requests left after the job ended
  reg  [Jobs-1:0] drain_want;
  wire [Jobs-1:0] drain_grant;
  reg  [JobW-1:0] drain_pick;
  reg  [Tags-1:0] drain_match;
  always @(*) begin : b_drain_pick
    integer j;
    integer t;
    drain_pick = {JobW{1'b0}};
    for (j = 0; j < Jobs; j = j + 1) begin
      drain_want[j] = (job_state[j] == JobDrain);
      if (drain_grant[j]) begin
        drain_pick = j[JobW-1:0];
      end
    end
    for (t = 0; t < Tags; t = t + 1) begin
      drain_match[t] = tag_valid[t] && (tag_job[t] == drain_pick);
    end
  end

  wire [TagIndexW-1:0] drain_index;
  wire                 drain_found;
  hic_prio_enc #(
      .N      (Tags),
      .W      (TagIndexW),
      .ONE_HOT(0)
  ) u_drain_index (
      .in   (drain_match),
      .found(drain_found),
      .index(drain_index)
  );

  localparam integer ForwardW = `HIC_TAG_W + 2 + DataW;
  wire fq_full;
  wire fq_empty;
  wire [1:0] fq_count;
  wire [ForwardW-1:0] fq_head;

  wire xo_live = (job_state[out_job] == JobRun);
  wire xo_send = xo_valid && xo_live && !job_bad[out_job] && match_any && !fq_full;
  assign xo_ready = !xo_live || job_bad[out_job] || !match_any || (!match_more && !fq_full);

  wire drain_any = |drain_want;
  wire drain_send = drain_any && !xo_send && !fq_full && drain_found;
  wire drain_close = drain_any && !drain_found;

  hic_rr_arb #(
      .N(Jobs)
  ) u_drain_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drain_want),
      .advance(drain_close),
      .grant  (drain_grant)
  );

  // host tag of a request index
  wire [TagIndexW-1:0] send_index = xo_send ? match_index : drain_index;
  wire [`HIC_TAG_W-1:0] send_tag;
  assign send_tag[`HIC_TAG_PORT]  = send_index[SlotW];
  assign send_tag[`HIC_TAG_WRITE] = 1'b0;
  assign send_tag[`HIC_TAG_SLOT]  = send_index[SlotW-1:0];

  hic_fifo #(
      .WIDTH(ForwardW),
      .DEPTH(2)
  ) u_forward (
      .clk(clk),
      .rst_n(rst_n),
      .push(xo_send || drain_send),
      .push_data({send_tag, xo_send ? `HIC_RESP_OKAY : `HIC_RESP_SLVERR,
                  xo_send ? xo_data : {DataW{1'b0}}}),
      .full(fq_full),
      .pop(fv_valid && fv_ready),
      .pop_data(fq_head),
      .empty(fq_empty),
      .count(fq_count)
  );

  assign fv_valid = !fq_empty;
  assign fv_tag   = fq_head[ForwardW-1-:`HIC_TAG_W];
  assign fv_resp  = fq_head[DataW+:2];
  assign fv_data  = fq_head[DataW-1:0];

  // ----------------------------------------------------------------------------
  // Job state
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin : b_jobs
    integer j;
    if (!rst_n) begin
      for (j = 0; j < Jobs; j = j + 1) begin
        job_state[j] <= JobFree;
      end
    end else begin
      for (j = 0; j < Jobs; j = j + 1) begin
        if (do_open && (new_job == j[JobW-1:0])) begin
          job_state[j] <= JobStart;
          job_page[j]  <= dj_page;
          job_chunk[j] <= dj_chunk;
          job_next[j]  <= {NextW{1'b0}};
        end else begin
          if (start_fire && (start_pick == j[JobW-1:0])) begin
            job_state[j] <= JobRun;
          end
          if (xo_valid && xo_ready && xo_live && (xo_job == j[IdW-1:0]) &&
              ({1'b0, xo_line} >= job_next[j])) begin
            job_next[j] <= {1'b0, xo_line} + 1'b1;
          end
          if (td_valid && (td_job == j[IdW-1:0])) begin
            job_state[j] <= JobDrain;
          end
          if (drain_close && (drain_pick == j[JobW-1:0])) begin
            job_state[j] <= JobFree;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Requests by tag
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin : b_tags
    integer t;
    if (!rst_n) begin
      tag_valid <= {Tags{1'b0}};
    end else begin
      for (t = 0; t < Tags; t = t + 1) begin
        if ((do_open || do_merge) && (dj_index == t[TagIndexW-1:0])) begin
          tag_valid[t] <= 1'b1;
          tag_job[t]   <= do_open ? new_job : merge_job;
          tag_line[t]  <= dj_line;
        end else if ((xo_send && (match_index == t[TagIndexW-1:0])) ||
                     (drain_send && (drain_index == t[TagIndexW-1:0]))) begin
          tag_valid[t] <= 1'b0;
        end
      end
    end
  end

  assign dj_idle = (&free_vec) && fq_empty && !ts_valid && !start_read_reg;

endmodule
