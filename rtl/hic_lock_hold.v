// ============================================================================
// hic_lock_hold.v : held host requests, wake-up and replay
// ============================================================================

`include "hic_defs.vh"

module hic_lock_hold #(
    parameter integer TAGS        = 192,
    parameter integer INDEX_W     = 8,
    parameter integer PORT_TAGS   = 96,
    parameter integer WRITE_FIRST = 64,
    parameter integer ENTRIES     = 32,
    parameter integer CTX_W       = 5,
    parameter integer LINE_W      = 6,
    parameter integer LANES       = 4
) (
    input wire clk,
    input wire rst_n,

    // requests parked by the dispatch stage
    input wire [            LANES-1:0] hold_valid,
    input wire [    LANES*INDEX_W-1:0] hold_index,
    input wire [ LANES*`HIC_TAG_W-1:0] hold_tag,
    input wire [LANES*`HIC_LINE_W-1:0] hold_line,
    input wire [            LANES-1:0] hold_full,
    input wire [          LANES*2-1:0] hold_wait,
    input wire [      LANES*CTX_W-1:0] hold_ctx,

    // flags of the request in the dispatch stage
    input  wire [        LANES-1:0] disp_valid,
    input  wire [LANES*INDEX_W-1:0] disp_index,
    input  wire [        LANES-1:0] disp_keep,
    output wire [        LANES-1:0] flag_failed,
    output wire [        LANES-1:0] flag_expired,

    // wake-up events
    input  wire [ENTRIES-1:0] released,
    input  wire [ENTRIES-1:0] failed,
    input  wire               ld_valid,
    input  wire               ld_ok,
    input  wire [  CTX_W-1:0] ld_ctx,
    input  wire [ LINE_W-1:0] ld_line,
    input  wire               fd_valid,
    input  wire               alloc_retry,
    output wire               alloc_wait,
    output wire               write_wait,
    input  wire [       31:0] cfg_alloc_timeout,

    // contexts that host requests are held on
    output wire [ENTRIES-1:0] ctx_waited,

    // replays into the bank pipelines
    input  wire [            LANES-1:0] admit,
    output wire [            LANES-1:0] lr_valid,
    input  wire [            LANES-1:0] lr_ready,
    output wire [LANES*`HIC_LINE_W-1:0] lr_line,
    output wire [ LANES*`HIC_TAG_W-1:0] lr_tag,
    output wire [            LANES-1:0] lr_full
);

  localparam integer RecordW = `HIC_LINE_W + 1 + `HIC_TAG_W;
  localparam integer LaneW = (LANES > 1) ? $clog2(LANES) : 1;

  // ----------------------------------------------------------------------------
  // Wait reasons
  // ----------------------------------------------------------------------------
  localparam [1:0] WaitLine = 2'd0;
  localparam [1:0] WaitEntry = 2'd1;
  localparam [1:0] WaitAlloc = 2'd2;
  localparam [1:0] WaitNow = 2'd3;

  reg  [       TAGS-1:0] held_reg;
  reg  [       TAGS-1:0] wake_reg;
  reg  [     TAGS*2-1:0] wait_reg;
  reg  [ TAGS*CTX_W-1:0] ctx_reg;
  reg  [TAGS*LINE_W-1:0] line_reg;
  reg  [ TAGS*LaneW-1:0] lane_reg;
  reg  [       TAGS-1:0] failed_reg;
  wire [       TAGS-1:0] expired_bits;
  wire [       TAGS-1:0] armed_bits;

  reg  [           31:0] now_reg;
  reg                    fd_valid_reg;

  wire [       TAGS-1:0] picked;
  wire [       TAGS-1:0] for_frame;

  wire                   any_release = |released;
  wire                   frame_arrived = fd_valid && !fd_valid_reg;
  wire                   line_written = ld_valid && ld_ok;
  wire [           31:0] timeout = (cfg_alloc_timeout == 32'd0) ? 32'd1 : cfg_alloc_timeout;

  genvar tag;
  genvar lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg      <= 32'd0;
      fd_valid_reg <= 1'b0;
    end else begin
      now_reg      <= now_reg + 32'd1;
      fd_valid_reg <= fd_valid;
    end
  end

  assign alloc_wait = |for_frame;
  assign write_wait = |armed_bits;

  // ----------------------------------------------------------------------------
  // Per-tag hold state
  // ----------------------------------------------------------------------------
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag
      localparam integer IsWrite = ((tag % PORT_TAGS) >= WRITE_FIRST) ? 1 : 0;

      reg               park;
      reg  [       1:0] park_wait;
      reg  [ CTX_W-1:0] park_ctx;
      reg  [LINE_W-1:0] park_line;
      reg  [ LaneW-1:0] park_lane;
      reg               consume;

      wire [       1:0] wait_now = wait_reg[tag*2+:2];
      wire [ CTX_W-1:0] ctx = ctx_reg[tag*CTX_W+:CTX_W];
      wire [LINE_W-1:0] line = line_reg[tag*LINE_W+:LINE_W];
      wire              on_entry = (wait_now == WaitLine) || (wait_now == WaitEntry);
      wire              expiring;

      assign for_frame[tag] = held_reg[tag] && (wait_now == WaitAlloc);

      always @(*) begin : b_park
        integer index;
        park      = 1'b0;
        park_wait = WaitNow;
        park_ctx  = {CTX_W{1'b0}};
        park_line = {LINE_W{1'b0}};
        park_lane = {LaneW{1'b0}};
        consume   = 1'b0;
        for (index = 0; index < LANES; index = index + 1) begin
          if (hold_valid[index] && hold_index[index*INDEX_W+:INDEX_W] == tag) begin
            park      = 1'b1;
            park_wait = hold_wait[index*2+:2];
            park_ctx  = hold_ctx[index*CTX_W+:CTX_W];
            park_line = hold_line[index*`HIC_LINE_W+:LINE_W];
            park_lane = index[LaneW-1:0];
          end
          if (disp_valid[index] && disp_index[index*INDEX_W+:INDEX_W] == tag) begin
            consume = 1'b1;
          end
        end
      end

      // wake events of a parked request
      wire wake_event = held_reg[tag] && !wake_reg[tag] && (
          (wait_now == WaitLine && line_written && ld_ctx == ctx && ld_line == line) ||
          (on_entry && (released[ctx] || failed[ctx])) ||
          (wait_now == WaitAlloc && (any_release || frame_arrived || alloc_retry ||
                                     expired_bits[tag] || expiring)));

      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg[tag]                <= 1'b0;
          wake_reg[tag]                <= 1'b0;
          wait_reg[tag*2+:2]           <= WaitNow;
          ctx_reg[tag*CTX_W+:CTX_W]    <= {CTX_W{1'b0}};
          line_reg[tag*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          lane_reg[tag*LaneW+:LaneW]   <= {LaneW{1'b0}};
        end else if (park) begin
          held_reg[tag] <= 1'b1;
          wake_reg[tag]                  <= (park_wait == WaitNow) ||
              (park_wait == WaitLine && line_written && ld_ctx == park_ctx &&
               ld_line == park_line) ||
              (park_wait == WaitAlloc && (any_release || frame_arrived || alloc_retry ||
                                          expired_bits[tag] || expiring));
          wait_reg[tag*2+:2] <= park_wait;
          ctx_reg[tag*CTX_W+:CTX_W] <= park_ctx;
          line_reg[tag*LINE_W+:LINE_W] <= park_line;
          lane_reg[tag*LaneW+:LaneW] <= park_lane;
        end else if (picked[tag]) begin
          held_reg[tag] <= 1'b0;
          wake_reg[tag] <= 1'b0;
        end else if (wake_event) begin
          wake_reg[tag] <= 1'b1;
        end
      end

      // A promote released without a commit has failed, so the requests it
      // held answer SLVERR when they replay. A failed promote whose commit
      // waits for a way of a pinned set fails them without a release.
      always @(posedge clk) begin
        if (!rst_n) begin
          failed_reg[tag] <= 1'b0;
        end else if (park || consume) begin
          failed_reg[tag] <= 1'b0;
        end else if (held_reg[tag] && on_entry && failed[ctx]) begin
          failed_reg[tag] <= 1'b1;
        end
      end

      // Allocation deadline, armed at the first park for a frame. A write
      // keeps it while it parks for a frame again and answers SLVERR once it
      // expires. A read keeps it through every park, so a read that loses each
      // arriving frame still stops waiting on time.
      reg [31:0] deadline_reg;
      reg        armed_reg;
      reg        expired_bit_reg;
      reg        keep;

      always @(*) begin : b_keep
        integer index;
        keep = 1'b0;
        for (index = 0; index < LANES; index = index + 1) begin
          if (disp_valid[index] && disp_index[index*INDEX_W+:INDEX_W] == tag) begin
            keep = (IsWrite != 0) ? disp_keep[index] : park;
          end
        end
      end

      assign expired_bits[tag] = expired_bit_reg;
      assign armed_bits[tag] = armed_reg && (IsWrite != 0);

      assign expiring = armed_reg && (now_reg == deadline_reg) && !(consume && !keep);

      always @(posedge clk) begin
        if (!rst_n) begin
          deadline_reg    <= 32'd0;
          armed_reg       <= 1'b0;
          expired_bit_reg <= 1'b0;
        end else if (consume && !keep) begin
          armed_reg       <= 1'b0;
          expired_bit_reg <= 1'b0;
        end else begin
          if (park && park_wait == WaitAlloc && !armed_reg && !expired_bit_reg) begin
            deadline_reg <= now_reg + timeout;
            armed_reg    <= 1'b1;
          end else if (expiring) begin
            armed_reg <= 1'b0;
          end
          if (expiring) begin
            expired_bit_reg <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Contexts with held requests
  // ----------------------------------------------------------------------------
  reg [ENTRIES-1:0] waited;
  reg [ENTRIES-1:0] ctx_waited_reg;

  always @(*) begin : b_waited
    integer index;
    waited = {ENTRIES{1'b0}};
    for (index = 0; index < TAGS; index = index + 1) begin
      if (held_reg[index] && (wait_reg[index*2+:2] == WaitLine ||
                              wait_reg[index*2+:2] == WaitEntry)) begin
        waited[ctx_reg[index*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_waited_reg <= {ENTRIES{1'b0}};
    end else begin
      ctx_waited_reg <= waited;
    end
  end

  assign ctx_waited = ctx_waited_reg;

  // ----------------------------------------------------------------------------
  // Flags seen by the dispatch stage
  // ----------------------------------------------------------------------------
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_flags
      wire [INDEX_W-1:0] index = disp_index[lane*INDEX_W+:INDEX_W];
      assign flag_failed[lane]  = failed_reg[index];
      assign flag_expired[lane] = expired_bits[index];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Replay lanes
  // ----------------------------------------------------------------------------
  wire [LANES*TAGS-1:0] lane_grant;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_replay
      wire [TAGS-1:0] candidates;
      wire [TAGS-1:0] grant;
      reg [INDEX_W-1:0] grant_index;
      reg out_valid_reg;

      for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_candidate
        assign candidates[tag] = held_reg[tag] && wake_reg[tag] &&
            (lane_reg[tag*LaneW+:LaneW] == lane);
      end

      // A replay is picked only while the lane admits new requests, so a
      // replay never exceeds the admission bound of the bank.
      wire pick = admit[lane] && (!out_valid_reg || lr_ready[lane]) && (|candidates);

      hic_rr_arb #(
          .N(TAGS)
      ) u_pick (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (candidates),
          .advance(pick),
          .grant  (grant)
      );

      always @(*) begin : b_encode
        integer index;
        grant_index = {INDEX_W{1'b0}};
        for (index = 0; index < TAGS; index = index + 1) begin
          if (grant[index]) begin
            grant_index = grant_index | index[INDEX_W-1:0];
          end
        end
      end

      assign lane_grant[lane*TAGS+:TAGS] = grant & {TAGS{pick}};

      // parked line, full flag and tag
      wire [RecordW-1:0] record;

      hic_ram_1r1w #(
          .WIDTH(RecordW),
          .DEPTH(TAGS)
      ) u_store (
          .clk(clk),
          .wen(hold_valid[lane]),
          .waddr(hold_index[lane*INDEX_W+:INDEX_W]),
          .wdata({
            hold_tag[lane*`HIC_TAG_W+:`HIC_TAG_W],
            hold_full[lane],
            hold_line[lane*`HIC_LINE_W+:`HIC_LINE_W]
          }),
          .ren(pick),
          .raddr(grant_index),
          .rdata(record)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg <= 1'b0;
        end else if (pick) begin
          out_valid_reg <= 1'b1;
        end else if (lr_ready[lane]) begin
          out_valid_reg <= 1'b0;
        end
      end

      assign lr_valid[lane]                         = out_valid_reg;
      assign lr_line[lane*`HIC_LINE_W+:`HIC_LINE_W] = record[`HIC_LINE_W-1:0];
      assign lr_full[lane]                          = record[`HIC_LINE_W];
      assign lr_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]    = record[RecordW-1-:`HIC_TAG_W];
    end
  endgenerate

  // one-hot of the tags picked this cycle over all lanes
  reg [TAGS-1:0] picked_any;

  always @(*) begin : b_picked
    integer index;
    picked_any = {TAGS{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      picked_any = picked_any | lane_grant[index*TAGS+:TAGS];
    end
  end

  assign picked = picked_any;

endmodule
