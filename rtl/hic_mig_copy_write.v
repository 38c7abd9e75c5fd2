// ============================================================================
// hic_mig_copy_write.v : copier write tags, write issue and responses
// ============================================================================

`include "hic_defs.vh"

module hic_mig_copy_write #(
    parameter integer FAR_EN   = 0,
    parameter integer CONTEXTS = `HIC_LK_ENTRIES,
    parameter integer TASKS    = 64,
    parameter integer SLOTS    = 64,
    parameter integer CTX_W    = $clog2(CONTEXTS),
    parameter integer TASK_W   = $clog2(TASKS),
    parameter integer SLOT_W   = $clog2(SLOTS)
) (
    input wire clk,
    input wire rst_n,

    // write issue from the line buffer
    output wire                           wf_queue_ok,
    input  wire                           wf_from_queue,
    input  wire [             TASK_W-1:0] wf_task,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] wf_line,
    input  wire [        `HIC_LINE_W-1:0] wf_addr,
    input  wire                           wf_far,
    input  wire                           wf_claimed,
    input  wire                           wf_zero,
    input  wire [        `HIC_DATA_W-1:0] buf_rdata,

    // migration class writes
    output wire                   gw_valid,
    input  wire                   gw_ready,
    output wire [`HIC_LINE_W-1:0] gw_addr,
    output wire [     SLOT_W-1:0] gw_tag,
    output wire [`HIC_DATA_W-1:0] gw_data,
    input  wire                   gbr_valid,
    input  wire [     SLOT_W-1:0] gbr_tag,
    input  wire [            1:0] gbr_resp,

    // far-tier line port, reads and writes
    input  wire                   frq_empty,
    input  wire [`HIC_LINE_W-1:0] frq_addr,
    input  wire [     SLOT_W-1:0] frq_slot,
    output wire                   frq_pop,
    output wire                   fq_valid,
    input  wire                   fq_ready,
    output wire                   fq_write,
    output wire [`HIC_LINE_W-1:0] fq_addr,
    output wire [     SLOT_W-1:0] fq_tag,
    output wire [`HIC_DATA_W-1:0] fq_data,
    input  wire                   fqb_valid,
    input  wire [     SLOT_W-1:0] fqb_tag,
    input  wire [            1:0] fqb_resp,

    // final write responses
    output wire              wb_ok,
    output wire              wb_fail,
    output wire [TASK_W-1:0] wb_task,
    output wire              wb_far,
    output wire [       1:0] wb_resp,

    // copy lines that failed before their write
    input wire                           yq_fail,
    input wire                           yq_fail_claimed,
    input wire [              CTX_W-1:0] yq_ctx,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] yq_line,

    // line done reports
    output reg                           ld_valid,
    output reg [              CTX_W-1:0] ld_ctx,
    output reg [`HIC_LINE_IN_PAGE_W-1:0] ld_line,
    output reg                           ld_ok,

    output wire tags_idle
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

  // ----------------------------------------------------------------------------
  // Write tags
  // ----------------------------------------------------------------------------
  // A line leaves its slot when its write is issued. The write keeps a tag,
  // the downstream ID of the write, with a copy of its address and data in the
  // tag RAM for the one retry, so the slot is not held for the write latency.
  reg  [Slots-1:0] wt_busy;
  reg  [Slots-1:0] wt_retried;
  reg  [Slots-1:0] wt_claimed;
  reg  [Slots-1:0] wt_far;
  reg  [TaskW-1:0] wt_task                            [0:Slots-1];
  reg  [LineW-1:0] wt_line                            [0:Slots-1];

  wire [Slots-1:0] one = {{(Slots - 1) {1'b0}}, 1'b1};
  wire             any_tag;
  wire [SlotW-1:0] free_tag;

  hic_prio_enc #(
      .N(Slots),
      .W(SlotW)
  ) u_free_tag (
      .in   (~wt_busy),
      .found(any_tag),
      .index(free_tag)
  );

  assign tags_idle = !(|wt_busy);

  // retries of failed writes
  wire [SlotW-1:0] wb_tag;
  wire             wr_push;
  wire             wr_pop;
  wire [SlotW-1:0] wr_head;
  wire             wr_empty;
  wire             wr_full;
  wire [  SlotW:0] wr_count;

  hic_fifo_ram #(
      .WIDTH(SlotW),
      .DEPTH(Slots)
  ) u_write_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wr_push),
      .push_data(wb_tag),
      .full     (wr_full),
      .pop      (wr_pop),
      .pop_data (wr_head),
      .empty    (wr_empty),
      .count    (wr_count)
  );

  // ----------------------------------------------------------------------------
  // Write issue
  // ----------------------------------------------------------------------------
  localparam integer WriteW = SlotW + AddrW + 1 + DataW;
  wire ws_full;
  wire ws_empty;
  wire [StageCountW-1:0] ws_count;
  wire [WriteW-1:0] ws_head;
  wire ws_pop;

  reg wf_valid_reg;
  reg wf_retry_reg;
  reg [SlotW-1:0] wf_tag_reg;
  reg wf_zero_reg;

  wire ws_room = ({1'b0, ws_count} + {{StageCountW{1'b0}}, wf_valid_reg}) < StageDepth[StageCountW:0];
  wire wf_from_retry = ws_room && !wr_empty;
  wire wf_fire = wf_from_retry || wf_from_queue;

  // A retry goes ahead of every first issue, also while it is read from the
  // retry queue's register file.
  assign wf_queue_ok = ws_room && (wr_count == {(SlotW + 1) {1'b0}}) && any_tag;
  assign wr_pop = wf_from_retry;

  always @(posedge clk) begin
    if (!rst_n) begin
      wf_valid_reg <= 1'b0;
      wf_retry_reg <= 1'b0;
      wf_tag_reg   <= {SlotW{1'b0}};
      wf_zero_reg  <= 1'b0;
    end else begin
      wf_valid_reg <= wf_fire;
      if (wf_fire) begin
        wf_retry_reg <= wf_from_retry;
        wf_tag_reg   <= wf_from_retry ? wr_head : free_tag;
        wf_zero_reg  <= wf_zero;
      end
    end
  end

  // the slot's line on the first issue, the tag copy on the retry
  localparam integer CopyW = AddrW + DataW;
  wire [CopyW-1:0] tag_rdata;
  wire wf_first = wf_valid_reg && !wf_retry_reg;
  wire [DataW-1:0] wf_data = wf_retry_reg ? tag_rdata[DataW-1:0] :
      wf_zero_reg ? {DataW{1'b0}} : buf_rdata;
  wire [AddrW-1:0] wf_line_addr = wf_retry_reg ? tag_rdata[CopyW-1:DataW] : wf_addr;

  hic_ram_1r1w #(
      .WIDTH(CopyW),
      .DEPTH(Slots)
  ) u_tag_ram (
      .clk  (clk),
      .wen  (wf_first),
      .waddr(wf_tag_reg),
      .wdata({wf_line_addr, wf_data}),
      .ren  (wf_from_retry),
      .raddr(wr_head),
      .rdata(tag_rdata)
  );

  hic_fifo #(
      .WIDTH(WriteW),
      .DEPTH(StageDepth)
  ) u_write_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wf_valid_reg),
      .push_data({wf_tag_reg, wf_line_addr, wt_far[wf_tag_reg], wf_data}),
      .full     (ws_full),
      .pop      (ws_pop),
      .pop_data (ws_head),
      .empty    (ws_empty),
      .count    (ws_count)
  );

  wire ws_head_far = ws_head[DataW];
  assign gw_valid = !ws_empty && !ws_head_far;
  assign gw_tag   = ws_head[WriteW-1-:SlotW];
  assign gw_addr  = ws_head[DataW+1+:AddrW];
  assign gw_data  = ws_head[DataW-1:0];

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
      assign fq_addr  = pick_write ? ws_head[DataW+1+:AddrW] : frq_addr;
      assign fq_tag   = pick_write ? gw_tag : frq_slot;
      assign fq_data  = ws_head[DataW-1:0];
      assign ws_pop   = (gw_valid && gw_ready) || (pick_write && far_write && fq_ready);
      assign frq_pop  = !pick_write && far_read && fq_ready;
    end else begin : g_near
      assign fq_valid = 1'b0;
      assign fq_write = 1'b0;
      assign fq_addr  = {AddrW{1'b0}};
      assign fq_tag   = {SlotW{1'b0}};
      assign fq_data  = {DataW{1'b0}};
      assign ws_pop   = gw_valid && gw_ready;
      assign frq_pop  = 1'b0;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Write responses
  // ----------------------------------------------------------------------------
  wire wb_valid = gbr_valid || ((FAR_EN != 0) && fqb_valid && !gbr_valid);
  assign wb_tag = gbr_valid ? gbr_tag : fqb_tag;
  wire wb_error = wb_valid && wb_resp[1];
  wire wb_retry = wb_error && !wt_retried[wb_tag];

  assign wb_resp = gbr_valid ? gbr_resp : fqb_resp;
  assign wb_far  = !gbr_valid;
  assign wb_task = wt_task[wb_tag];
  assign wb_ok   = wb_valid && !wb_resp[1];
  assign wb_fail = wb_error && wt_retried[wb_tag];
  assign wr_push = wb_retry;

  // line done reports
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
      ld_ctx   <= {CTX_W{1'b0}};
      ld_line  <= {LineW{1'b0}};
      ld_ok    <= 1'b0;
    end else begin
      ld_valid <= ((wb_ok || wb_fail) && wt_claimed[wb_tag]) || (yq_fail && yq_fail_claimed);
      if (wb_ok || wb_fail) begin
        ld_ctx  <= wb_task[CTX_W-1:0];
        ld_line <= wt_line[wb_tag];
        ld_ok   <= wb_ok;
      end else begin
        ld_ctx  <= yq_ctx;
        ld_line <= yq_line;
        ld_ok   <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Tag state update
  // ----------------------------------------------------------------------------
  // tags are taken at the first issue and freed at the final response
  wire [Slots-1:0] tag_take = wf_from_queue ? (one << free_tag) : {Slots{1'b0}};
  wire [Slots-1:0] tag_free = (wb_ok || wb_fail) ? (one << wb_tag) : {Slots{1'b0}};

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
          wt_claimed[i] <= wf_claimed;
          wt_far[i]     <= wf_far;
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
        wt_task[i] <= wf_task;
        wt_line[i] <= wf_line;
      end
    end
  end

endmodule
