// ============================================================================
// hic_mig_cmd_walk.v : translation table walker and page move starts
// ============================================================================

`include "hic_defs.vh"

module hic_mig_cmd_walk #(
    parameter integer FAR_EN = 0
) (
    input wire clk,
    input wire rst_n,

    // control from the command sequencer
    input  wire                   walk_start,
    input  wire [            1:0] walk_mode,
    input  wire [`HIC_PAGE_W-1:0] walk_first,
    input  wire [  `HIC_PAGE_W:0] walk_end,
    input  wire [ `HIC_IDX_W-1:0] walk_limit,
    input  wire [ `HIC_IDX_W-1:0] walk_chunk_first,
    input  wire [   `HIC_IDX_W:0] walk_chunk_end,
    input  wire                   walk_fix_only,
    output wire                   walk_busy,
    output wire                   walk_fix_pending,
    output wire                   walk_error,
    output wire                   walk_no_space,
    output wire [           31:0] walk_moved,
    output wire                   walk_frame_recover,

    // geometry and frame reserve
    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,
    input wire [ `HIC_IDX_W-1:0] pol_frame_low_wm,
    input wire [ `HIC_IDX_W-1:0] pol_frame_high_wm,
    input wire [ `HIC_IDX_W-1:0] al_frames,
    input wire                   epoch_tick,

    // table reads
    output wire                   wm_valid,
    input  wire                   wm_ready,
    output wire [`HIC_LINE_W-1:0] wm_addr,
    output wire [`HIC_DSRC_W-1:0] wm_src,
    input  wire                   wmr_valid,
    input  wire [`HIC_DSRC_W-1:0] wmr_src,
    input  wire [`HIC_DATA_W-1:0] wmr_data,
    input  wire [            1:0] wmr_resp,

    // page moves
    output wire                   ms_valid,
    input  wire                   ms_ready,
    output wire [  `HIC_MK_W-1:0] ms_kind,
    output wire [`HIC_PAGE_W-1:0] ms_page,
    input  wire                   md_valid,
    input  wire [`HIC_PAGE_W-1:0] md_page,
    input  wire [  `HIC_MD_W-1:0] md_status,
    input  wire                   md_end,
    input  wire                   md_requeue,
    input  wire [  `HIC_MK_W-1:0] md_kind
);

  localparam [1:0] ModeResize = 2'd0;
  localparam [1:0] ModeCompact = 2'd1;
  localparam [1:0] ModeDisable = 2'd2;
  localparam [1:0] ModeDrain = 2'd3;

  localparam integer PageW = `HIC_PAGE_W;
  localparam integer IdxW = `HIC_IDX_W;
  localparam integer LineW = PageW - 1;
  localparam integer Sources = 8;
  localparam integer SourceW = 3;
  localparam integer QueueDepth = 16;
  localparam integer QueueCountW = $clog2(QueueDepth + 1);
  localparam integer MoveW = PageW + `HIC_MK_W;
  localparam integer Slots = `HIC_E_SLOTS;
  localparam integer SlotsW = Slots * IdxW;
  localparam integer LengthW = `HIC_BLOCK_LEN_W;
  localparam integer EntryW = `HIC_ENTRY_W;
  localparam integer OutW = 8;
  localparam integer PauseW = 3;
  localparam [PauseW-1:0] PauseTicks = 3'd4;
  localparam [QueueCountW:0] QueueRoom = QueueDepth[QueueCountW:0];
  localparam integer FixDepth = 64;
  localparam integer FixCountW = $clog2(FixDepth + 1);
  localparam integer FixW = 1 + MoveW;
  localparam [FixCountW:0] FixRoom = 32;
  localparam [OutW-1:0] MovesLimit = 8'd8;

  // ----------------------------------------------------------------------------
  // Walk state
  // ----------------------------------------------------------------------------
  reg active_reg;
  reg stop_reg;
  reg error_reg;
  reg no_space_reg;
  reg [31:0] moved_reg;
  reg [LineW-1:0] next_line_reg;
  reg [LineW:0] lines_left_reg;
  reg [OutW-1:0] moves_out_reg;
  reg [PauseW-1:0] pause_ticks_reg;
  reg recover_reg;

  // The last line holds page walk_end - 1.
  wire [LineW:0] first_line = {1'b0, walk_first[PageW-1:1]};
  wire [LineW:0] line_span = walk_end[PageW:1] + {{LineW{1'b0}}, walk_end[0]} - first_line;

  // ----------------------------------------------------------------------------
  // Read requests
  // ----------------------------------------------------------------------------
  // A source stays busy from its request until its two entries leave the
  // decision stage. A request is made only when both move queues have room
  // for every entry still in flight, so no decision is ever dropped.
  reg [Sources-1:0] source_busy_reg;
  reg [LineW-1:0] source_line_reg[0:Sources-1];
  reg req_valid_reg;
  reg [`HIC_LINE_W-1:0] req_addr_reg;
  reg [SourceW-1:0] req_source_reg;

  wire [Sources-1:0] source_free = ~source_busy_reg;
  wire [Sources-1:0] free_prefix;
  wire [Sources-1:0] free_pick = free_prefix & ~(free_prefix << 1);
  reg [SourceW-1:0] free_index;
  reg [SourceW:0] busy_count;
  integer source_index;

  hic_prefix_or #(
      .N(Sources)
  ) u_free_prefix (
      .in (source_free),
      .out(free_prefix)
  );

  always @(*) begin
    free_index = {SourceW{1'b0}};
    busy_count = {(SourceW + 1) {1'b0}};
    for (source_index = 0; source_index < Sources; source_index = source_index + 1) begin
      if (free_pick[source_index]) begin
        free_index = source_index[SourceW-1:0];
      end
      busy_count = busy_count + {{SourceW{1'b0}}, source_busy_reg[source_index]};
    end
  end

  wire [QueueCountW-1:0] even_count;
  wire [QueueCountW-1:0] odd_count;
  wire queue_room = ({1'b0, even_count} + {{(QueueCountW - SourceW) {1'b0}}, busy_count} <
                     QueueRoom) && ({1'b0, odd_count} +
                     {{(QueueCountW - SourceW) {1'b0}}, busy_count} < QueueRoom);
  wire req_free = !req_valid_reg || wm_ready;
  wire req_load = active_reg && !stop_reg && (lines_left_reg != {(LineW + 1) {1'b0}}) &&
      req_free && (|source_free) && queue_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg  <= 1'b0;
      req_addr_reg   <= {`HIC_LINE_W{1'b0}};
      req_source_reg <= {SourceW{1'b0}};
    end else if (req_load) begin
      req_valid_reg  <= 1'b1;
      req_addr_reg   <= {cfg_tt_base, 6'd0} + {{(`HIC_LINE_W - LineW) {1'b0}}, next_line_reg};
      req_source_reg <= free_index;
    end else if (wm_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (req_load) begin
      source_line_reg[free_index] <= next_line_reg;
    end
  end

  assign wm_valid = req_valid_reg;
  assign wm_addr  = req_addr_reg;
  assign wm_src   = `HIC_MSRC_WALK_LO | {{(`HIC_DSRC_W - SourceW) {1'b0}}, req_source_reg};

  // ----------------------------------------------------------------------------
  // Response register
  // ----------------------------------------------------------------------------
  reg                resp_valid_reg;
  reg  [SourceW-1:0] resp_source_reg;
  reg  [  LineW-1:0] resp_line_reg;
  reg                resp_error_reg;
  reg  [ EntryW-1:0] resp_even_reg;
  reg  [ EntryW-1:0] resp_odd_reg;

  wire [SourceW-1:0] wmr_index = wmr_src[SourceW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= 1'b0;
    end else begin
      resp_valid_reg <= wmr_valid;
    end
  end

  always @(posedge clk) begin
    if (wmr_valid) begin
      resp_source_reg <= wmr_index;
      resp_line_reg   <= source_line_reg[wmr_index];
      resp_error_reg  <= wmr_resp[1];
      resp_even_reg   <= wmr_data[EntryW-1:0];
      resp_odd_reg    <= wmr_data[2*EntryW-1:EntryW];
    end
  end

  // ----------------------------------------------------------------------------
  // Entry decode
  // ----------------------------------------------------------------------------
  wire [`HIC_PAYLOAD_W-1:0] even_payload;
  wire [`HIC_PAYLOAD_W-1:0] odd_payload;
  wire even_double;
  wire odd_double;

  hic_entry_dec u_even_dec (
      .entry       (resp_even_reg),
      .payload     (even_payload),
      .raw_payload (),
      .any_error   (),
      .single_error(),
      .double_error(even_double)
  );

  hic_entry_dec u_odd_dec (
      .entry       (resp_odd_reg),
      .payload     (odd_payload),
      .raw_payload (),
      .any_error   (),
      .single_error(),
      .double_error(odd_double)
  );

  reg                      dec_valid_reg;
  reg [       SourceW-1:0] dec_source_reg;
  reg [         LineW-1:0] dec_line_reg;
  reg [               1:0] dec_bad_reg;
  reg [2*`HIC_STATE_W-1:0] dec_state_reg;
  reg [     2*LengthW-1:0] dec_length_reg;
  reg [      2*SlotsW-1:0] dec_slots_reg;

  // A failed read or an uncorrectable entry leaves the walker without a
  // location, so the command ends with ERROR if the page is in scope.
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg <= 1'b0;
    end else begin
      dec_valid_reg <= resp_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (resp_valid_reg) begin
      dec_source_reg <= resp_source_reg;
      dec_line_reg <= resp_line_reg;
      dec_bad_reg <= {resp_error_reg || odd_double, resp_error_reg || even_double};
      dec_state_reg <= {odd_payload[`HIC_E_STATE], even_payload[`HIC_E_STATE]};
      dec_length_reg <= {odd_payload[`HIC_E_LENGTH], even_payload[`HIC_E_LENGTH]};
      dec_slots_reg <= {
        odd_payload[`HIC_E_SLOT_LSB+:SlotsW], even_payload[`HIC_E_SLOT_LSB+:SlotsW]
      };
    end
  end

  // ----------------------------------------------------------------------------
  // Move decisions
  // ----------------------------------------------------------------------------
  wire [1:0] side_move;
  wire [1:0] side_fail;
  wire [2*`HIC_MK_W-1:0] side_kind;

  wire [IdxW-1:0] frame_limit = {3'd0, walk_limit[IdxW-1:3]};

  genvar side;
  genvar slot;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      localparam [0:0] SideBit = side;
      wire [PageW-1:0] page = {dec_line_reg, SideBit};
      wire [`HIC_STATE_W-1:0] state = dec_state_reg[side*`HIC_STATE_W+:`HIC_STATE_W];
      wire [LengthW-1:0] length = dec_length_reg[side*LengthW+:LengthW];
      wire [SlotsW-1:0] slots = dec_slots_reg[side*SlotsW+:SlotsW];
      wire [IdxW-1:0] slot0 = slots[IdxW-1:0];
      wire [Slots-1:0] used;
      wire [Slots-1:0] high;
      wire [Slots-1:0] in_range;

      for (slot = 0; slot < Slots; slot = slot + 1) begin : g_slot
        localparam [LengthW-1:0] SlotStart = slot * `HIC_CHUNK_BYTES;
        wire [IdxW-1:0] index = slots[slot*IdxW+:IdxW];

        assign used[slot] = (length > SlotStart);
        assign high[slot] = (index >= walk_limit);
        assign in_range[slot] = (index >= walk_chunk_first) && ({1'b0, index} < walk_chunk_end);
      end

      wire in_scope = (page >= walk_first) && ({1'b0, page} < walk_end);
      wire is_near = (state == `HIC_ST_NEAR);
      wire is_comp = (state == `HIC_ST_COMP);
      wire is_far = (FAR_EN != 0) && (state == `HIC_ST_FAR);
      wire is_error = !is_near && !is_comp && !is_far && (state != `HIC_ST_ZERO);
      wire chunk_high = |(used & high);
      wire frame_low = (slot0 < frame_limit);

      // An entry in the error state keeps the fields of its last state, so
      // it holds chunks when its length is set and otherwise the frame in
      // slot 0.
      wire error_holds = is_error &&
          ((length != {LengthW{1'b0}}) ? chunk_high : ((slot0 != {IdxW{1'b0}}) && frame_low));

      reg move;
      reg [`HIC_MK_W-1:0] kind;

      always @(*) begin
        move = 1'b0;
        kind = `HIC_MK_EVACUATE;
        case (walk_mode)
          ModeResize: begin
            if (is_comp && chunk_high) begin
              move = 1'b1;
              kind = `HIC_MK_EVACUATE;
            end else if (is_near && frame_low) begin
              move = 1'b1;
              kind = `HIC_MK_FRAME_COMPACT;
            end
          end
          ModeCompact: begin
            move = is_comp && |(used & in_range);
            kind = `HIC_MK_CHUNK_COMPACT;
          end
          ModeDisable: begin
            move = is_comp;
            kind = `HIC_MK_PROMOTE;
          end
          ModeDrain: begin
            move = is_far;
            kind = `HIC_MK_PROMOTE_FAR;
          end
          default: begin
            move = 1'b0;
          end
        endcase
      end

      wire bad = dec_bad_reg[side];

      assign side_move[side] = dec_valid_reg && in_scope && !bad && move;
      assign side_fail[side] = dec_valid_reg && in_scope &&
          (bad || ((walk_mode == ModeResize) && error_holds));
      assign side_kind[side*`HIC_MK_W+:`HIC_MK_W] = kind;
    end
  endgenerate

  reg                   pick_valid_reg;
  reg [    SourceW-1:0] pick_source_reg;
  reg [            1:0] pick_move_reg;
  reg                   pick_fail_reg;
  reg [      LineW-1:0] pick_line_reg;
  reg [2*`HIC_MK_W-1:0] pick_kind_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_move_reg  <= 2'b00;
      pick_fail_reg  <= 1'b0;
    end else begin
      pick_valid_reg <= dec_valid_reg;
      pick_move_reg  <= side_move;
      pick_fail_reg  <= |side_fail;
    end
  end

  always @(posedge clk) begin
    if (dec_valid_reg) begin
      pick_source_reg <= dec_source_reg;
      pick_line_reg   <= dec_line_reg;
      pick_kind_reg   <= side_kind;
    end
  end

  // ----------------------------------------------------------------------------
  // Move queues, one per page parity
  // ----------------------------------------------------------------------------
  wire even_empty;
  wire odd_empty;
  wire even_full;
  wire odd_full;
  wire [MoveW-1:0] even_head;
  wire [MoveW-1:0] odd_head;
  wire even_pop;
  wire odd_pop;

  wire even_push = pick_valid_reg && pick_move_reg[0] && !stop_reg;
  wire odd_push = pick_valid_reg && pick_move_reg[1] && !stop_reg;

  hic_fifo #(
      .WIDTH(MoveW),
      .DEPTH(QueueDepth)
  ) u_even_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (even_push),
      .push_data({pick_kind_reg[`HIC_MK_W-1:0], pick_line_reg, 1'b0}),
      .full     (even_full),
      .pop      (even_pop),
      .pop_data (even_head),
      .empty    (even_empty),
      .count    (even_count)
  );

  hic_fifo #(
      .WIDTH(MoveW),
      .DEPTH(QueueDepth)
  ) u_odd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (odd_push),
      .push_data({pick_kind_reg[2*`HIC_MK_W-1:`HIC_MK_W], pick_line_reg, 1'b1}),
      .full     (odd_full),
      .pop      (odd_pop),
      .pop_data (odd_head),
      .empty    (odd_empty),
      .count    (odd_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      source_busy_reg <= {Sources{1'b0}};
    end else begin
      source_busy_reg <= (source_busy_reg |
          ({{(Sources - 1) {1'b0}}, req_load} << free_index)) &
          ~({{(Sources - 1) {1'b0}}, pick_valid_reg} << pick_source_reg);
    end
  end

  // ----------------------------------------------------------------------------
  // Moves to start again
  // ----------------------------------------------------------------------------
  // A move taken over by a demand promote, and a demand promote that committed
  // into fenced frames, come back here and go ahead of the table's moves. An
  // entry flagged as an error is a page left in the error state in fenced
  // space, which ends the walk with ERROR.
  wire fix_empty;
  wire fix_full;
  wire [FixW-1:0] fix_head;
  wire [FixCountW-1:0] fix_count;
  wire fix_pop;
  wire fix_push = md_valid && md_requeue;
  wire fix_error = fix_head[FixW-1];
  wire [`HIC_MK_W-1:0] fix_kind = fix_head[MoveW-1:PageW];

  hic_fifo #(
      .WIDTH(FixW),
      .DEPTH(FixDepth)
  ) u_fix_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fix_push),
      .push_data({(md_status == `HIC_MD_ERROR), md_kind, md_page}),
      .full     (fix_full),
      .pop      (fix_pop),
      .pop_data (fix_head),
      .empty    (fix_empty),
      .count    (fix_count)
  );

  // ----------------------------------------------------------------------------
  // Move starts and the frame reserve
  // ----------------------------------------------------------------------------
  // Moves that take a frame wait while the free frames are at the reserve.
  // Walker moves in flight are capped well below the lock table, because a
  // frame compact of a hot page holds its entry for thousands of cycles and
  // demand promotes under traffic need more than the eight reserved entries.
  reg start_valid_reg;
  reg [`HIC_MK_W-1:0] start_kind_reg;
  reg [PageW-1:0] start_page_reg;
  reg turn_reg;

  wire [`HIC_MK_W-1:0] even_kind = even_head[MoveW-1:PageW];
  wire [`HIC_MK_W-1:0] odd_kind = odd_head[MoveW-1:PageW];
  wire reserve_low = (al_frames <= pol_frame_low_wm);
  wire moves_room = ({1'b0, moves_out_reg} + {{OutW{1'b0}}, start_valid_reg}) < {1'b0, MovesLimit};
  wire even_blocked = reserve_low && ((even_kind == `HIC_MK_PROMOTE) ||
      (even_kind == `HIC_MK_PROMOTE_FAR) || (even_kind == `HIC_MK_FRAME_COMPACT));
  wire odd_blocked = reserve_low && ((odd_kind == `HIC_MK_PROMOTE) ||
      (odd_kind == `HIC_MK_PROMOTE_FAR) || (odd_kind == `HIC_MK_FRAME_COMPACT));
  wire fix_blocked = reserve_low && ((fix_kind == `HIC_MK_PROMOTE) ||
      (fix_kind == `HIC_MK_PROMOTE_FAR) || (fix_kind == `HIC_MK_FRAME_COMPACT));
  wire fix_ready = active_reg && !fix_empty && !fix_error && !fix_blocked && moves_room;
  wire fix_fail = active_reg && !stop_reg && !fix_empty && fix_error;

  // Every move out may come back, so table moves start only while the fix
  // queue keeps room for all of them besides the fenced commits.
  wire [OutW:0] fix_load = {{(OutW + 1 - FixCountW) {1'b0}}, fix_count} + {1'b0, moves_out_reg};
  wire hint_room = (fix_load < {{(OutW - FixCountW) {1'b0}}, FixRoom});
  wire even_ready = !even_empty && !even_blocked && hint_room && moves_room;
  wire odd_ready = !odd_empty && !odd_blocked && hint_room && moves_room;
  wire start_free = !start_valid_reg || ms_ready;
  wire take_fix = fix_ready;
  wire take_odd = !take_fix && odd_ready && (!even_ready || turn_reg);
  wire take_even = !take_fix && even_ready && !take_odd;
  wire start_load = start_free && !stop_reg && (take_fix || take_even || take_odd);
  wire paused = active_reg && !stop_reg && !(take_fix || take_even || take_odd) &&
      ((!even_empty && even_blocked) || (!odd_empty && odd_blocked) ||
       (!fix_empty && !fix_error && fix_blocked));

  // After a stop the queues are emptied without starting their moves.
  assign even_pop = stop_reg ? !even_empty : (start_load && take_even);
  assign odd_pop  = stop_reg ? !odd_empty : (start_load && take_odd);
  assign fix_pop  = stop_reg ? !fix_empty : ((start_load && take_fix) || fix_fail);

  always @(posedge clk) begin
    if (!rst_n) begin
      start_valid_reg <= 1'b0;
      start_kind_reg  <= `HIC_MK_PROMOTE;
      start_page_reg  <= {PageW{1'b0}};
      turn_reg        <= 1'b0;
    end else if (start_load) begin
      start_valid_reg <= 1'b1;
      start_kind_reg <= take_fix ? fix_kind : (take_odd ? odd_kind : even_kind);
      start_page_reg  <= take_fix ? fix_head[PageW-1:0] :
          (take_odd ? odd_head[PageW-1:0] : even_head[PageW-1:0]);
      turn_reg <= take_fix ? turn_reg : !take_odd;
    end else if (ms_ready) begin
      start_valid_reg <= 1'b0;
    end
  end

  assign ms_valid = start_valid_reg;
  assign ms_kind  = start_kind_reg;
  assign ms_page  = start_page_reg;

  wire move_started = start_valid_reg && ms_ready;
  wire move_ended = md_valid && md_end;

  // ----------------------------------------------------------------------------
  // Progress and results
  // ----------------------------------------------------------------------------
  wire reserve_timeout = paused && epoch_tick && (pause_ticks_reg == PauseTicks - 1'b1);
  wire move_failed = move_ended && (md_status == `HIC_MD_ERROR);
  wire move_no_space = move_ended && (md_status == `HIC_MD_NO_SPACE);
  wire fail_now = (pick_valid_reg && pick_fail_reg) || move_failed || fix_fail;
  wire no_space_now = move_no_space || reserve_timeout;

  wire drained = !req_valid_reg && (source_busy_reg == {Sources{1'b0}}) && !resp_valid_reg &&
      !dec_valid_reg && !pick_valid_reg && even_empty && odd_empty && fix_empty &&
      !start_valid_reg && (moves_out_reg == {OutW{1'b0}});
  wire scan_done = stop_reg || (lines_left_reg == {(LineW + 1) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      stop_reg        <= 1'b0;
      error_reg       <= 1'b0;
      no_space_reg    <= 1'b0;
      moved_reg       <= 32'd0;
      next_line_reg   <= {LineW{1'b0}};
      lines_left_reg  <= {(LineW + 1) {1'b0}};
      moves_out_reg   <= {OutW{1'b0}};
      pause_ticks_reg <= {PauseW{1'b0}};
    end else if (walk_start) begin
      active_reg <= 1'b1;
      stop_reg <= 1'b0;
      error_reg <= 1'b0;
      no_space_reg <= 1'b0;
      moved_reg <= 32'd0;
      next_line_reg <= first_line[LineW-1:0];
      lines_left_reg  <= (walk_fix_only || (walk_end == {(PageW + 1) {1'b0}})) ?
          {(LineW + 1) {1'b0}} : line_span;
      pause_ticks_reg <= {PauseW{1'b0}};
    end else begin
      if (active_reg && scan_done && drained) begin
        active_reg <= 1'b0;
      end
      if (fail_now || no_space_now) begin
        stop_reg <= 1'b1;
      end
      if (fail_now) begin
        error_reg <= 1'b1;
      end
      if (no_space_now) begin
        no_space_reg <= 1'b1;
      end
      if (move_ended && (md_status == `HIC_MD_MOVED)) begin
        moved_reg <= moved_reg + 1'b1;
      end
      if (req_load) begin
        next_line_reg  <= next_line_reg + 1'b1;
        lines_left_reg <= lines_left_reg - 1'b1;
      end
      if (!paused) begin
        pause_ticks_reg <= {PauseW{1'b0}};
      end else if (epoch_tick) begin
        pause_ticks_reg <= pause_ticks_reg + 1'b1;
      end
      if (move_started && !move_ended) begin
        moves_out_reg <= moves_out_reg + 1'b1;
      end else if (move_ended && !move_started) begin
        moves_out_reg <= moves_out_reg - 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Frame recovery
  // ----------------------------------------------------------------------------
  // A pause at the reserve turns demotion on until the free frames reach the
  // high watermark, so that the walker is not paused again by the next frame
  // it takes.
  always @(posedge clk) begin
    if (!rst_n) begin
      recover_reg <= 1'b0;
    end else if (walk_start || !active_reg || stop_reg) begin
      recover_reg <= 1'b0;
    end else if (paused) begin
      recover_reg <= 1'b1;
    end else if (al_frames >= pol_frame_high_wm) begin
      recover_reg <= 1'b0;
    end
  end

  assign walk_busy        = active_reg;
  assign walk_fix_pending = !fix_empty;
  assign walk_error       = error_reg;
  assign walk_no_space    = no_space_reg;
  assign walk_moved       = moved_reg;
  assign walk_frame_recover = recover_reg;

endmodule
