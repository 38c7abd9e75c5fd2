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

    // flags of the request in the dispatch stage, looked up a stage earlier
    input  wire [LANES*INDEX_W-1:0] look_index,
    input  wire [        LANES-1:0] disp_valid,
    input  wire [LANES*INDEX_W-1:0] disp_index,
    input  wire [        LANES-1:0] disp_keep,
    output wire [        LANES-1:0] flag_failed,
    output wire [        LANES-1:0] flag_expired,

    // wake-up events, with one release or failure a lane on its own entry
    input  wire [      LANES-1:0] ev_release,
    input  wire [      LANES-1:0] ev_fail,
    input  wire [LANES*CTX_W-1:0] ev_ctx,
    input  wire                   ld_valid,
    input  wire                   ld_ok,
    input  wire [      CTX_W-1:0] ld_ctx,
    input  wire [     LINE_W-1:0] ld_line,
    input  wire                   fd_valid,
    input  wire                   alloc_retry,
    output wire                   alloc_wait,
    output wire                   write_wait,
    input  wire [           31:0] cfg_alloc_timeout,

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
  localparam integer WaitW = 2;
  localparam integer TimeW = 32;

  // Deadlines are kept whole in a register file per lane and swept one tag a
  // cycle. Once a deadline is nearer than one sweep, its low bits are
  // compared against the timer, which fires it in exactly the same cycle as
  // a full compare would.
  localparam integer NearW = $clog2(TAGS + 2);
  localparam [TimeW-1:0] NearSpan = 1 << NearW;
  localparam integer LastTag = TAGS - 1;

  // ----------------------------------------------------------------------------
  // Wait reasons
  // ----------------------------------------------------------------------------
  localparam [1:0] WaitLine = 2'd0;
  localparam [1:0] WaitEntry = 2'd1;
  localparam [1:0] WaitAlloc = 2'd2;
  localparam [1:0] WaitNow = 2'd3;

  // ----------------------------------------------------------------------------
  // Tag classes
  // ----------------------------------------------------------------------------
  function automatic [TAGS-1:0] write_tags;
    input integer first;
    integer tag;
    begin
      write_tags = {TAGS{1'b0}};
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        write_tags[tag] = ((tag % PORT_TAGS) >= first);
      end
    end
  endfunction

  localparam [TAGS-1:0] WriteTags = write_tags(WRITE_FIRST);

  // tags whose index has a given bit set
  function automatic [TAGS-1:0] index_bit_set;
    input integer bit_index;
    integer tag;
    begin
      index_bit_set = {TAGS{1'b0}};
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        index_bit_set[tag] = ((($unsigned(tag) >> bit_index) & 32'd1) != 32'd0);
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Hold state
  // ----------------------------------------------------------------------------
  // Multi-bit fields are kept as bit planes, bit b of every tag at
  // [b*TAGS +: TAGS], so each wake rule is one comparison across all tags
  // rather than a comparator per tag.
  reg  [       TAGS-1:0] held_reg;
  reg  [       TAGS-1:0] wake_reg;
  reg  [ WaitW*TAGS-1:0] wait_reg;
  reg  [ CTX_W*TAGS-1:0] ctx_reg;
  reg  [LINE_W*TAGS-1:0] line_reg;
  reg  [ LaneW*TAGS-1:0] lane_reg;
  reg  [       TAGS-1:0] failed_reg;
  reg  [       TAGS-1:0] armed_reg;
  reg  [       TAGS-1:0] expired_reg;
  reg  [       TAGS-1:0] near_reg;
  reg  [ NearW*TAGS-1:0] low_reg;

  reg  [      TimeW-1:0] now_reg;
  reg                    fd_valid_reg;

  wire [       TAGS-1:0] picked;

  // Releases and failures wake their requests one cycle late, which keeps
  // the commit decision of the dispatch stage off the context match of every
  // tag. A tag picked in the cycle of a failure still takes its flag.
  reg  [      LANES-1:0] ev_release_reg;
  reg  [      LANES-1:0] ev_fail_reg;
  reg  [LANES*CTX_W-1:0] ev_ctx_reg;
  reg  [       TAGS-1:0] picked_reg;

  wire                   any_release = |ev_release_reg;
  wire                   any_failed = |ev_fail_reg;
  wire                   frame_arrived = fd_valid && !fd_valid_reg;
  wire                   line_written = ld_valid && ld_ok;
  wire                   alloc_event = any_release || frame_arrived || alloc_retry;
  wire [      TimeW-1:0] timeout = (cfg_alloc_timeout == 32'd0) ? 32'd1 : cfg_alloc_timeout;
  wire [      TimeW-1:0] deadline_new = now_reg + timeout;

  // tags parked with a given wait reason
  function automatic [TAGS-1:0] wait_is;
    input [1:0] reason;
    input [WaitW*TAGS-1:0] planes;
    begin
      wait_is = (reason[0] ? planes[0+:TAGS] : ~planes[0+:TAGS]) &
          (reason[1] ? planes[TAGS+:TAGS] : ~planes[TAGS+:TAGS]);
    end
  endfunction

  wire [TAGS-1:0] for_line = wait_is(WaitLine, wait_reg);
  wire [TAGS-1:0] on_entry = for_line | wait_is(WaitEntry, wait_reg);
  wire [TAGS-1:0] for_alloc = wait_is(WaitAlloc, wait_reg);
  wire [TAGS-1:0] for_frame = held_reg & for_alloc;

  genvar lane;
  genvar index_bit;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg        <= {TimeW{1'b0}};
      fd_valid_reg   <= 1'b0;
      ev_release_reg <= {LANES{1'b0}};
      ev_fail_reg    <= {LANES{1'b0}};
      ev_ctx_reg     <= {(LANES * CTX_W) {1'b0}};
      picked_reg     <= {TAGS{1'b0}};
    end else begin
      now_reg        <= now_reg + 1'b1;
      fd_valid_reg   <= fd_valid;
      ev_release_reg <= ev_release;
      ev_fail_reg    <= ev_fail;
      ev_ctx_reg     <= ev_ctx;
      picked_reg     <= picked;
    end
  end

  assign alloc_wait = |for_frame;
  assign write_wait = |(armed_reg & WriteTags);

  // ----------------------------------------------------------------------------
  // Lane decode
  // ----------------------------------------------------------------------------
  reg [TAGS-1:0] park;
  reg [TAGS-1:0] park_wake;
  reg [TAGS-1:0] park_frame;
  reg [TAGS-1:0] consume;
  reg [TAGS-1:0] keep_write;
  reg [LANES*TAGS-1:0] park_lane;

  always @(*) begin : b_decode
    integer            index;
    reg     [TAGS-1:0] parked;
    reg     [TAGS-1:0] dispatched;
    reg     [     1:0] wait_code;
    reg                wake_now;
    park       = {TAGS{1'b0}};
    park_wake  = {TAGS{1'b0}};
    park_frame = {TAGS{1'b0}};
    consume    = {TAGS{1'b0}};
    keep_write = {TAGS{1'b0}};
    park_lane  = {(LANES * TAGS) {1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      parked = {{(TAGS - 1) {1'b0}}, hold_valid[index]} << hold_index[index*INDEX_W+:INDEX_W];
      dispatched = {{(TAGS - 1) {1'b0}}, disp_valid[index]} << disp_index[index*INDEX_W+:INDEX_W];
      wait_code = hold_wait[index*2+:2];
      wake_now = (wait_code == WaitNow) ||
          (wait_code == WaitLine && line_written &&
           ld_ctx == hold_ctx[index*CTX_W+:CTX_W] &&
           ld_line == hold_line[index*`HIC_LINE_W+:LINE_W]) ||
          (wait_code == WaitAlloc && alloc_event);
      park_lane[index*TAGS+:TAGS] = parked;
      park = park | parked;
      park_wake = park_wake | (wake_now ? parked : {TAGS{1'b0}});
      park_frame = park_frame | ((wait_code == WaitAlloc) ? parked : {TAGS{1'b0}});
      consume = consume | dispatched;
      keep_write = keep_write | (disp_keep[index] ? dispatched : {TAGS{1'b0}});
    end
  end

  // ----------------------------------------------------------------------------
  // Field matches
  // ----------------------------------------------------------------------------
  reg [TAGS-1:0] line_match;
  reg [TAGS-1:0] entry_released;
  reg [TAGS-1:0] entry_failed;
  reg [TAGS-1:0] due;

  // The matches are evaluated only while their event is present, so the
  // wide comparisons cost nothing in the cycles without one.
  always @(*) begin : b_match
    integer            index;
    integer            plane;
    reg     [TAGS-1:0] same_ctx;
    index = 0;
    plane = 0;
    same_ctx = {TAGS{1'b0}};
    line_match = {TAGS{1'b0}};
    entry_released = {TAGS{1'b0}};
    entry_failed = {TAGS{1'b0}};
    due = {TAGS{1'b0}};
    if (line_written) begin
      line_match = {TAGS{1'b1}};
      for (plane = 0; plane < CTX_W; plane = plane + 1) begin
        line_match = line_match & (ld_ctx[plane] ? ctx_reg[plane*TAGS+:TAGS] :
            ~ctx_reg[plane*TAGS+:TAGS]);
      end
      for (plane = 0; plane < LINE_W; plane = plane + 1) begin
        line_match = line_match & (ld_line[plane] ? line_reg[plane*TAGS+:TAGS] :
            ~line_reg[plane*TAGS+:TAGS]);
      end
    end
    if (any_release || any_failed) begin
      for (index = 0; index < LANES; index = index + 1) begin
        same_ctx = {TAGS{1'b1}};
        for (plane = 0; plane < CTX_W; plane = plane + 1) begin
          same_ctx = same_ctx & (ev_ctx_reg[index*CTX_W+plane] ? ctx_reg[plane*TAGS+:TAGS] :
              ~ctx_reg[plane*TAGS+:TAGS]);
        end
        entry_released = entry_released | (ev_release_reg[index] ? same_ctx : {TAGS{1'b0}});
        entry_failed   = entry_failed | (ev_fail_reg[index] ? same_ctx : {TAGS{1'b0}});
      end
    end
    if (|near_reg) begin
      due = near_reg;
      for (plane = 0; plane < NearW; plane = plane + 1) begin
        due = due & (now_reg[plane] ? low_reg[plane*TAGS+:TAGS] : ~low_reg[plane*TAGS+:TAGS]);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Held, woken and failed
  // ----------------------------------------------------------------------------
  // A promote released without a commit has failed, so the requests it held
  // answer SLVERR when they replay. A failed promote whose commit waits for a
  // way of a pinned set fails them without a release.
  wire [TAGS-1:0] clear = consume & ~((WriteTags & keep_write) | (~WriteTags & park));
  wire [TAGS-1:0] expiring = armed_reg & due & ~clear;
  wire [TAGS-1:0] frame_wake = (alloc_event ? {TAGS{1'b1}} : {TAGS{1'b0}}) | expired_reg | expiring;
  wire [TAGS-1:0] wake_event = held_reg & ((for_line & line_match) |
                                           (on_entry & (entry_released | entry_failed)) |
                                           (for_alloc & frame_wake));

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg   <= {TAGS{1'b0}};
      wake_reg   <= {TAGS{1'b0}};
      failed_reg <= {TAGS{1'b0}};
    end else begin
      held_reg <= park | (held_reg & ~picked);
      wake_reg <= (park & (park_wake | (park_frame & (expired_reg | expiring)))) |
          (~park & ~picked & (wake_reg | wake_event));
      failed_reg <= ~(park | consume) &
          (failed_reg | ((held_reg | picked_reg) & on_entry & entry_failed));
    end
  end

  // parked wait, context, line and lane
  function automatic [TAGS-1:0] plane_write;
    input [TAGS-1:0] plane;
    input [LANES*TAGS-1:0] parked;
    input [LANES-1:0] value;
    integer index;
    begin
      plane_write = plane;
      for (index = 0; index < LANES; index = index + 1) begin
        plane_write = (plane_write & ~parked[index*TAGS+:TAGS]) |
            (value[index] ? parked[index*TAGS+:TAGS] : {TAGS{1'b0}});
      end
    end
  endfunction

  // bit b of a field from every lane
  function automatic [LANES-1:0] lane_bits;
    input [LANES*TimeW-1:0] fields;
    input integer width;
    input integer field_bit;
    integer index;
    begin
      for (index = 0; index < LANES; index = index + 1) begin
        lane_bits[index] = fields[index*width+field_bit];
      end
    end
  endfunction

  reg [ WaitW*TAGS-1:0] wait_next;
  reg [ CTX_W*TAGS-1:0] ctx_next;
  reg [LINE_W*TAGS-1:0] line_next;
  reg [ LaneW*TAGS-1:0] lane_next;

  always @(*) begin : b_fields
    integer                   index;
    integer                   plane;
    reg     [LANES*TimeW-1:0] lines;
    reg     [LANES*TimeW-1:0] lanes;
    lines = {(LANES * TimeW) {1'b0}};
    lanes = {(LANES * TimeW) {1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      lines[index*LINE_W+:LINE_W] = hold_line[index*`HIC_LINE_W+:LINE_W];
      lanes[index*LaneW+:LaneW]   = index[LaneW-1:0];
    end
    plane = 0;
    wait_next = wait_reg;
    ctx_next = ctx_reg;
    line_next = line_reg;
    lane_next = lane_reg;
    if (|park) begin
      for (plane = 0; plane < WaitW; plane = plane + 1) begin
        wait_next[plane*TAGS+:TAGS] = plane_write(
          wait_reg[plane*TAGS+:TAGS],
          park_lane,
          lane_bits(
            {{(LANES * (TimeW - WaitW)) {1'b0}}, hold_wait}, WaitW, plane)
        );
      end
      for (plane = 0; plane < CTX_W; plane = plane + 1) begin
        ctx_next[plane*TAGS+:TAGS] = plane_write(
          ctx_reg[plane*TAGS+:TAGS],
          park_lane,
          lane_bits(
            {{(LANES * (TimeW - CTX_W)) {1'b0}}, hold_ctx}, CTX_W, plane)
        );
      end
      for (plane = 0; plane < LINE_W; plane = plane + 1) begin
        line_next[plane*TAGS+:TAGS] =
            plane_write(line_reg[plane*TAGS+:TAGS], park_lane, lane_bits(lines, LINE_W, plane));
      end
      for (plane = 0; plane < LaneW; plane = plane + 1) begin
        lane_next[plane*TAGS+:TAGS] =
            plane_write(lane_reg[plane*TAGS+:TAGS], park_lane, lane_bits(lanes, LaneW, plane));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {(WaitW * TAGS) {1'b1}};
      ctx_reg  <= {(CTX_W * TAGS) {1'b0}};
      line_reg <= {(LINE_W * TAGS) {1'b0}};
      lane_reg <= {(LaneW * TAGS) {1'b0}};
    end else begin
      wait_reg <= wait_next;
      ctx_reg  <= ctx_next;
      line_reg <= line_next;
      lane_reg <= lane_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Allocation deadlines
  // ----------------------------------------------------------------------------
  // Armed at the first park for a frame. A write keeps it while it parks for
  // a frame again and answers SLVERR once it expires. A read keeps it through
  // every park, so a read that loses each arriving frame still stops waiting
  // on time.
  wire [TAGS-1:0] arm = park & park_frame & ~armed_reg & ~expired_reg & ~clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg   <= {TAGS{1'b0}};
      expired_reg <= {TAGS{1'b0}};
    end else begin
      armed_reg   <= (armed_reg & ~clear & ~expiring) | arm;
      expired_reg <= (expired_reg | expiring) & ~clear;
    end
  end

  wire near_at_arm = (timeout < NearSpan);

  // The arm of each lane's own tag, decided from its index alone. A tag is
  // in one bank pipeline at a time, so no other lane parks or consumes it,
  // and this avoids reducing the whole arm vector for the register file
  // write.
  wire [LANES-1:0] lane_arm;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_arm
      wire [INDEX_W-1:0] arm_index = hold_index[lane*INDEX_W+:INDEX_W];
      wire arm_consumed = disp_valid[lane] && (disp_index[lane*INDEX_W+:INDEX_W] == arm_index);
      wire arm_clear = arm_consumed && WriteTags[arm_index] && !disp_keep[lane];

      assign lane_arm[lane] = hold_valid[lane] && (hold_wait[lane*2+:2] == WaitAlloc) &&
          !armed_reg[arm_index] && !expired_reg[arm_index] && !arm_clear;
    end
  endgenerate

  always @(posedge clk) begin : b_low
    integer plane;
    if (!rst_n) begin
      low_reg <= {(NearW * TAGS) {1'b0}};
    end else begin
      for (plane = 0; plane < NearW; plane = plane + 1) begin
        low_reg[plane*TAGS+:TAGS] <= (low_reg[plane*TAGS+:TAGS] & ~arm) |
            (deadline_new[plane] ? arm : {TAGS{1'b0}});
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Deadline sweep
  // ----------------------------------------------------------------------------
  // A tag is read again within TAGS + 1 cycles, so the read that first finds
  // its deadline nearer than NearSpan still finds it in the future. A read
  // in the cycle of the tag's own arm is dropped, because the register file
  // does not return data written in that cycle.
  reg  [    INDEX_W-1:0] sweep_reg;
  reg  [    INDEX_W-1:0] sweep_tag_reg;
  reg  [      LaneW-1:0] sweep_lane_reg;
  reg                    sweep_valid_reg;
  wire [      LaneW-1:0] sweep_lane;
  wire [LANES*TimeW-1:0] lane_deadline;

  generate
    for (index_bit = 0; index_bit < LaneW; index_bit = index_bit + 1) begin : g_sweep_lane
      wire [TAGS-1:0] plane = lane_reg[index_bit*TAGS+:TAGS];
      assign sweep_lane[index_bit] = plane[sweep_reg];
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_deadline
      hic_ram_1r1w #(
          .WIDTH(TimeW),
          .DEPTH(TAGS)
      ) u_deadline (
          .clk  (clk),
          .wen  (lane_arm[lane]),
          .waddr(hold_index[lane*INDEX_W+:INDEX_W]),
          .wdata(deadline_new),
          .ren  (1'b1),
          .raddr(sweep_reg),
          .rdata(lane_deadline[lane*TimeW+:TimeW])
      );
    end
  endgenerate

  reg sweep_arm;

  always @(*) begin : b_sweep_arm
    integer index;
    sweep_arm = 1'b0;
    for (index = 0; index < LANES; index = index + 1) begin
      if (lane_arm[index] && (hold_index[index*INDEX_W+:INDEX_W] == sweep_reg)) begin
        sweep_arm = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg       <= {INDEX_W{1'b0}};
      sweep_tag_reg   <= {INDEX_W{1'b0}};
      sweep_lane_reg  <= {LaneW{1'b0}};
      sweep_valid_reg <= 1'b0;
    end else begin
      sweep_reg       <= (sweep_reg == LastTag[INDEX_W-1:0]) ? {INDEX_W{1'b0}} : sweep_reg + 1'b1;
      sweep_tag_reg   <= sweep_reg;
      sweep_lane_reg  <= sweep_lane;
      sweep_valid_reg <= armed_reg[sweep_reg] && !sweep_arm;
    end
  end

  wire [TimeW-1:0] sweep_deadline = lane_deadline[sweep_lane_reg*TimeW+:TimeW];
  wire [TimeW-1:0] sweep_left = sweep_deadline - now_reg;
  wire sweep_near = sweep_valid_reg && (sweep_left < NearSpan);
  wire [TAGS-1:0] sweep_hit = {{(TAGS - 1) {1'b0}}, sweep_near} << sweep_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      near_reg <= {TAGS{1'b0}};
    end else begin
      near_reg <= ((near_reg | sweep_hit) & armed_reg & ~clear & ~expiring & ~arm) |
          (near_at_arm ? arm : {TAGS{1'b0}});
    end
  end

  // ----------------------------------------------------------------------------
  // Contexts with held requests
  // ----------------------------------------------------------------------------
  // The context vector only orders the copier's picks, so it is gathered
  // over WaitGroups cycles from one group of tags a cycle and may lag the
  // held set by up to twice that.
  localparam integer WaitGroups = 4;
  localparam integer GroupTags = (TAGS + WaitGroups - 1) / WaitGroups;
  localparam integer PaddedTags = GroupTags * WaitGroups;
  localparam integer GroupW = $clog2(WaitGroups);
  localparam integer LastGroup = WaitGroups - 1;

  function automatic [ENTRIES-1:0] waited_on;
    input [GroupTags-1:0] waiting;
    input [CTX_W*GroupTags-1:0] planes;
    integer entry;
    integer plane;
    integer width;
    reg [ENTRIES*GroupTags-1:0] level;
    begin
      level = {(ENTRIES * GroupTags) {1'b0}};
      level[0+:GroupTags] = waiting;
      width = 1;
      for (plane = 0; plane < CTX_W; plane = plane + 1) begin
        for (entry = 0; entry < width; entry = entry + 1) begin
          level[(entry+width)*GroupTags+:GroupTags] =
              level[entry*GroupTags+:GroupTags] & planes[plane*GroupTags+:GroupTags];
          level[entry*GroupTags+:GroupTags] =
              level[entry*GroupTags+:GroupTags] & ~planes[plane*GroupTags+:GroupTags];
        end
        width = width * 2;
      end
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        waited_on[entry] = |level[entry*GroupTags+:GroupTags];
      end
    end
  endfunction

  reg [         GroupW-1:0] scan_group_reg;
  reg [        ENTRIES-1:0] waited_sum_reg;
  reg [        ENTRIES-1:0] ctx_waited_reg;
  reg [      GroupTags-1:0] group_waiting;
  reg [CTX_W*GroupTags-1:0] group_planes;

  always @(*) begin : b_group
    integer                  plane;
    reg     [PaddedTags-1:0] padded;
    padded           = {PaddedTags{1'b0}};
    padded[TAGS-1:0] = held_reg & on_entry;
    group_waiting    = padded[scan_group_reg*GroupTags+:GroupTags];
    for (plane = 0; plane < CTX_W; plane = plane + 1) begin
      padded = {PaddedTags{1'b0}};
      padded[TAGS-1:0] = ctx_reg[plane*TAGS+:TAGS];
      group_planes[plane*GroupTags+:GroupTags] = padded[scan_group_reg*GroupTags+:GroupTags];
    end
  end

  wire [ENTRIES-1:0] group_waited = waited_on(group_waiting, group_planes);

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_group_reg <= {GroupW{1'b0}};
      waited_sum_reg <= {ENTRIES{1'b0}};
      ctx_waited_reg <= {ENTRIES{1'b0}};
    end else if (scan_group_reg == LastGroup[GroupW-1:0]) begin
      scan_group_reg <= {GroupW{1'b0}};
      waited_sum_reg <= {ENTRIES{1'b0}};
      ctx_waited_reg <= waited_sum_reg | group_waited;
    end else begin
      scan_group_reg <= scan_group_reg + 1'b1;
      waited_sum_reg <= waited_sum_reg | group_waited;
    end
  end

  assign ctx_waited = ctx_waited_reg;

  // ----------------------------------------------------------------------------
  // Flags seen by the dispatch stage
  // ----------------------------------------------------------------------------
  // The compare stage passes its request to the dispatch stage in the next
  // cycle, so each flag is read by the tag of the compare stage and
  // registered. That tag is neither held, parked nor dispatched in this
  // cycle, so its registered flag is the one the dispatch stage would read.
  reg [LANES-1:0] flag_failed_reg;
  reg [LANES-1:0] flag_expired_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_flags
      wire [INDEX_W-1:0] ahead = look_index[lane*INDEX_W+:INDEX_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          flag_failed_reg[lane]  <= 1'b0;
          flag_expired_reg[lane] <= 1'b0;
        end else begin
          flag_failed_reg[lane]  <= failed_reg[ahead];
          flag_expired_reg[lane] <= expired_reg[ahead] || (armed_reg[ahead] && due[ahead]);
        end
      end
    end
  endgenerate

  assign flag_failed  = flag_failed_reg;
  assign flag_expired = flag_expired_reg;

  // ----------------------------------------------------------------------------
  // Replay lanes
  // ----------------------------------------------------------------------------
  wire [LANES*TAGS-1:0] lane_grant;
  wire [TAGS-1:0] ready = held_reg & wake_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_replay
      reg [TAGS-1:0] candidates;

      localparam [LaneW-1:0] Lane = lane;

      always @(*) begin : b_candidates
        integer plane;
        candidates = ready;
        for (plane = 0; plane < LaneW; plane = plane + 1) begin
          candidates = candidates & (Lane[plane] ? lane_reg[plane*TAGS+:TAGS] :
              ~lane_reg[plane*TAGS+:TAGS]);
        end
      end

      wire [TAGS-1:0] grant;
      wire [INDEX_W-1:0] grant_index;
      reg out_valid_reg;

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

      for (index_bit = 0; index_bit < INDEX_W; index_bit = index_bit + 1) begin : g_encode
        localparam [TAGS-1:0] Members = index_bit_set(index_bit);
        assign grant_index[index_bit] = |(grant & Members);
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
