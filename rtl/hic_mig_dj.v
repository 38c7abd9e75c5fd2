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
    input  wire                           xs_valid,
    input  wire [             TASK_W-2:0] xs_job,
    input  wire                           xs_ok,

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


  reg  [          1:0] job_state [0:Jobs-1];
  reg  [    PageW-1:0] job_page  [0:Jobs-1];
  reg  [     IdxW-1:0] job_chunk [0:Jobs-1];
  reg  [    NextW-1:0] job_next  [0:Jobs-1];

  // Requests are kept by host tag, each with its job and line. A read tag is
  // in flight at most once, so the lines of one read can all join one job.
  reg  [     Tags-1:0] tag_valid;
  reg  [     JobW-1:0] tag_job   [0:Tags-1];
  reg  [    LineW-1:0] tag_line  [0:Tags-1];

  wire [TagIndexW-1:0] dj_index;
  assign dj_index = {dj_tag[`HIC_TAG_PORT], dj_tag[`HIC_TAG_SLOT]};

  // Lowest set tag of a vector, found by a tree of pairs so that the search
  // is seven mux levels deep instead of a prefix followed by an encoder.
  function [TagIndexW-1:0] lowest_tag;
    input [Tags-1:0] vector;
    reg [Tags-1:0] found;
    reg [Tags*TagIndexW-1:0] index;
    integer level;
    integer node;
    begin
      found = vector;
      index = {(Tags * TagIndexW) {1'b0}};
      for (level = 0; level < TagIndexW; level = level + 1) begin
        for (node = 0; node < (Tags >> (level + 1)); node = node + 1) begin
          if (found[2*node]) begin
            index[node*TagIndexW+:TagIndexW] = index[2*node*TagIndexW+:TagIndexW];
          end else begin
            index[node*TagIndexW+:TagIndexW] = index[(2*node+1)*TagIndexW+:TagIndexW] |
                ({{(TagIndexW - 1) {1'b0}}, 1'b1} << level);
          end
          found[node] = found[2*node] | found[2*node+1];
        end
      end
      lowest_tag = index[TagIndexW-1:0];
    end
  endfunction

  // the write bit of a read tag is always clear
  wire unused_tag_write;
  assign unused_tag_write = dj_tag[`HIC_TAG_WRITE];

  // ----------------------------------------------------------------------------
  // Merge into a queued or running job, or open a new one
  // ----------------------------------------------------------------------------
  // A job is matched by its first chunk, which names the page and the block,
  // because a chunk is not reused while a job that reads it is in flight. A
  // running job takes every line from the next one it will produce. A request
  // for the line on the decompressor output in the same cycle is put in the
  // reply queue with that line.
  wire [IdxW-1:0] dj_chunk = dj_entry[`HIC_E_SLOT0];
  reg  [Jobs-1:0] merge_hit;
  reg  [Jobs-1:0] free_vec;
  always @(*) begin : b_merge_hit
    integer j;
    for (j = 0; j < Jobs; j = j + 1) begin
      merge_hit[j] = (job_chunk[j] == dj_chunk) &&
          ((job_state[j] == JobStart) ||
           ((job_state[j] == JobRun) && ({1'b0, dj_line} >= job_next[j])));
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
  // Output lines
  // ----------------------------------------------------------------------------
  // A line is taken whenever the reply queue has a free slot, also when no
  // request waits for it, so that xo_ready comes from a flop. The tags it
  // answers go into its slot as a vector.
  wire            fq_full;
  wire [JobW-1:0] out_job = xo_job[JobW-1:0];
  wire            xo_take = xo_valid && !fq_full;
  wire            xo_live = (job_state[out_job] == JobRun);
  wire            xo_good = xo_live && !job_bad[out_job];

  reg  [Tags-1:0] line_match;
  always @(*) begin : b_line_match
    integer t;
    for (t = 0; t < Tags; t = t + 1) begin
      line_match[t] = tag_valid[t] && (tag_job[t] == out_job) && (tag_line[t] == xo_line);
    end
  end

  // request joining the job of the output line in the same cycle
  wire [Tags-1:0] dj_onehot = {{(Tags - 1) {1'b0}}, 1'b1} << dj_index;
  wire join_now = do_merge && merge_onehot[out_job] && (dj_line == xo_line) && xo_take && xo_good;

  wire xo_push = xo_take && xo_good && ((|line_match) || join_now);
  wire [Tags-1:0] xo_tags = line_match | (join_now ? dj_onehot : {Tags{1'b0}});

  assign xo_ready = !fq_full;

  // ----------------------------------------------------------------------------
  // Drain: a job that has ended answers its remaining requests with SLVERR
  // ----------------------------------------------------------------------------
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

  // every remaining request of the job leaves in one slot
  wire drain_any = |drain_want;
  wire drain_found = |drain_match;
  wire drain_push = drain_any && drain_found && !xo_push && !fq_full;
  wire drain_close = drain_any && (!drain_found || drain_push);

  hic_rr_arb #(
      .N(Jobs)
  ) u_drain_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drain_want),
      .advance(drain_close),
      .grant  (drain_grant)
  );

  // ----------------------------------------------------------------------------
  // Reply queue: two slots, each a line, its tags and its lowest tag
  // ----------------------------------------------------------------------------
  reg  [      1:0] fq_count_reg;
  reg  [ Tags-1:0] fq_tags_reg  [0:1];
  reg  [DataW-1:0] fq_data_reg  [0:1];
  reg  [      1:0] fq_error_reg;

  // entry pushed this cycle
  wire             push;
  wire [ Tags-1:0] push_tags;
  wire [DataW-1:0] push_data;
  wire             push_error;
  assign push       = xo_push || drain_push;
  assign push_tags  = xo_push ? xo_tags : drain_match;
  assign push_data  = xo_push ? xo_data : {DataW{1'b0}};
  assign push_error = !xo_push;

  // Tag indices are encoded when a slot is written, so fv_tag comes from a
  // register. The pushed vector is encoded with and without a joining
  // request, and the late join and push selects pick the result.
  wire [TagIndexW-1:0] line_index = lowest_tag(line_match);
  wire [TagIndexW-1:0] join_index = lowest_tag(line_match | dj_onehot);
  wire [TagIndexW-1:0] drain_index = lowest_tag(drain_match);
  wire [TagIndexW-1:0] push_index;
  assign push_index = xo_push ? (join_now ? join_index : line_index) : drain_index;

  reg  [TagIndexW-1:0] head_index_reg;
  reg  [TagIndexW-1:0] tail_index_reg;

  // tags of the head after its lowest one
  wire [     Tags-1:0] head_tags = fq_tags_reg[0];
  wire [     Tags-1:0] head_first = {{(Tags - 1) {1'b0}}, 1'b1} << head_index_reg;
  wire [     Tags-1:0] head_rest = head_tags & ~head_first;
  wire [TagIndexW-1:0] rest_index = lowest_tag(head_rest);

  wire                 head_take = fv_valid && fv_ready;
  wire                 pop = head_take && !(|head_rest);

  assign fq_full = (fq_count_reg == 2'd2);
  assign fv_valid = (fq_count_reg != 2'd0);
  assign fv_tag[`HIC_TAG_PORT] = head_index_reg[SlotW];
  assign fv_tag[`HIC_TAG_WRITE] = 1'b0;
  assign fv_tag[`HIC_TAG_SLOT] = head_index_reg[SlotW-1:0];
  assign fv_data = fq_data_reg[0];
  assign fv_resp = fq_error_reg[0] ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;

  // a slot found empty by a push, after the pop of this cycle
  wire fill_head = push && ((fq_count_reg == 2'd0) || ((fq_count_reg == 2'd1) && pop));
  wire fill_tail = push && (fq_count_reg == 2'd1) && !pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      fq_count_reg <= 2'd0;
    end else begin
      fq_count_reg <= fq_count_reg + {1'b0, push} - {1'b0, pop};
    end
  end

  always @(posedge clk) begin
    if (fill_head) begin
      fq_tags_reg[0]  <= push_tags;
      fq_data_reg[0]  <= push_data;
      fq_error_reg[0] <= push_error;
      head_index_reg  <= push_index;
    end else if (pop) begin
      fq_tags_reg[0]  <= fq_tags_reg[1];
      fq_data_reg[0]  <= fq_data_reg[1];
      fq_error_reg[0] <= fq_error_reg[1];
      head_index_reg  <= tail_index_reg;
    end else if (head_take) begin
      fq_tags_reg[0] <= head_rest;
      head_index_reg <= rest_index;
    end
    if (fill_tail) begin
      fq_tags_reg[1]  <= push_tags;
      fq_data_reg[1]  <= push_data;
      fq_error_reg[1] <= push_error;
      tail_index_reg  <= push_index;
    end
  end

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
          if (xo_take && xo_live && (xo_job == j[IdW-1:0])) begin
            job_next[j] <= {1'b0, xo_line} + 1'b1;
          end
          // A malformed block is decoded again from line 0, and a failing job
          // end comes after the last line of its attempt, so the lines of the
          // first attempt can join the second.
          if (xs_valid && !xs_ok && (xs_job == j[IdW-1:0])) begin
            job_next[j] <= {NextW{1'b0}};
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
          tag_valid[t] <= !join_now;
          tag_job[t]   <= do_open ? new_job : merge_job;
          tag_line[t]  <= dj_line;
        end else if (push && push_tags[t]) begin
          tag_valid[t] <= 1'b0;
        end
      end
    end
  end

  assign dj_idle = (&free_vec) && !fv_valid && !ts_valid && !start_read_reg;

endmodule
