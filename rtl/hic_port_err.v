// ============================================================================
// hic_port_err.v : error queue, record IDs and host event counts
// ============================================================================

`include "hic_defs.vh"

module hic_port_err #(
    parameter integer ERR_DROP_W = 3
) (
    input wire clk,
    input wire rst_n,

    // error lanes of hic_mcache, hic_lock and hic_far
    input  wire [           3-1:0] ir_valid,
    input  wire [3*`HIC_ERR_W-1:0] ir_rec,
    input  wire [           3-1:0] ir_host,
    input  wire [3*ERR_DROP_W-1:0] ir_drop,
    output wire [           3-1:0] ir_res_valid,
    output wire [3*`HIC_ERR_W-1:0] ir_res_rec,
    output wire [3*ERR_DROP_W-1:0] ir_res_drop,

    // tag to ID lookups in the four channels
    output wire [ 3*`HIC_SLOT_W-1:0] lookup_slot,
    output wire [3*`HIC_WSLOT_W-1:0] lookup_wslot,
    input  wire [   3*`HIC_ID_W-1:0] rd0_lookup_id,
    input  wire [   3*`HIC_ID_W-1:0] wr0_lookup_id,
    input  wire [   3*`HIC_ID_W-1:0] rd1_lookup_id,
    input  wire [   3*`HIC_ID_W-1:0] wr1_lookup_id,

    // records of the channels, failed lines in lanes 0 to 3
    input  wire [           8-1:0] err_lane_valid,
    input  wire [8*`HIC_ERR_W-1:0] err_lane_rec,
    output wire [           4-1:0] answer_taken,

    // channel events
    input wire [       4-1:0] channel_error,
    input wire [       2-1:0] rd_line,
    input wire [`HIC_LEN_W:0] wr0_lines,
    input wire [`HIC_LEN_W:0] wr1_lines,

    // errors, events and status
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    output wire [ERR_DROP_W-1:0] err_drop,
    output wire [           1:0] ev_rd_lines,
    output wire [           1:0] ev_wr_lines,
    output wire [           1:0] ev_host_err,
    output wire                  quiet
);

  localparam integer Lookups = 3;
  localparam integer BacklogW = 8;

  // Write lines wait from their B to the counter lane. The backlog stays below
  // the W beats of every write burst the two ports can hold (2 x 32 x 256).
  localparam integer LineBacklogW = 16;

  // error queue
  localparam integer ErrLanes = 8;
  localparam integer LineLanes = 4;
  localparam integer AnswerLanes = ErrLanes - LineLanes;
  localparam integer AnswerW = 2;
  localparam integer ErrDepth = 8;
  localparam integer ErrPtrW = $clog2(ErrDepth);
  localparam integer ErrCountW = $clog2(ErrDepth + 1);
  localparam integer ErrLaneCountW = $clog2(ErrLanes + 1);

  // A port-answered record enters only while ErrReserve entries stay free
  // behind it, which keeps room for a cycle of failed lines from all four
  // streams. Such a record waits in its channel instead of being dropped.
  localparam integer ErrReserve = 4;

  // hic_cfg holds one record per lane and serves its three lanes in round
  // robin, so a record presented every ErrGap cycles always finds the
  // holding register free.
  localparam integer ErrGap = 3;
  localparam integer GapW = 2;

  // ----------------------------------------------------------------------------
  // Record ID resolution
  // ----------------------------------------------------------------------------
  // Records of a failed host line reach this stage with the line's tag in the
  // ID field. The tag is looked up in the cycle the record is presented, which
  // is no later than the cycle after the line's completion, so the slot still
  // names its burst. Every lane is delayed by one cycle whole, drop counts
  // included, so it keeps its order and its spacing.
  reg [           Lookups-1:0] ir_valid_reg;
  reg [Lookups*ERR_DROP_W-1:0] ir_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ir_valid_reg <= {Lookups{1'b0}};
      ir_drop_reg  <= {(Lookups * ERR_DROP_W) {1'b0}};
    end else begin
      ir_valid_reg <= ir_valid;
      ir_drop_reg  <= ir_drop;
    end
  end

  assign ir_res_valid = ir_valid_reg;
  assign ir_res_drop  = ir_drop_reg;

  genvar lookup;
  generate
    for (lookup = 0; lookup < Lookups; lookup = lookup + 1) begin : g_resolve
      wire [`HIC_ERR_W-1:0] record = ir_rec[lookup*`HIC_ERR_W+:`HIC_ERR_W];
      wire [7:0] code = record[`HIC_ERR_CODE];
      wire [`HIC_TAG_W-1:0] tag = record[`HIC_ERR_ID];

      // far demand lines carry info bit 2, and META_UNC of the SRAM copy bit 0
      wire far_line = ((code == `HIC_EC_DEM_RD) || (code == `HIC_EC_DEM_WR)) && record[2];
      // A record without a host request keeps ID 0 whatever its tag holds.
      wire host_line = ir_host[lookup] && ((code == `HIC_EC_NOT_IMPL) || (code == `HIC_EC_PINNED) ||
          (code == `HIC_EC_ALLOC_TO) || ((code == `HIC_EC_META_UNC) && record[0]) || far_line);
      reg [`HIC_ID_W-1:0] id;
      reg [`HIC_ERR_W-1:0] resolved;
      reg [`HIC_ERR_W-1:0] resolved_reg;

      assign lookup_slot[lookup*`HIC_SLOT_W+:`HIC_SLOT_W] = tag[`HIC_TAG_SLOT];
      assign lookup_wslot[lookup*`HIC_WSLOT_W+:`HIC_WSLOT_W] = tag[`HIC_WSLOT_W-1:0];

      always @* begin
        case ({
          tag[`HIC_TAG_PORT], tag[`HIC_TAG_WRITE]
        })
          2'b00:   id = rd0_lookup_id[lookup*`HIC_ID_W+:`HIC_ID_W];
          2'b01:   id = wr0_lookup_id[lookup*`HIC_ID_W+:`HIC_ID_W];
          2'b10:   id = rd1_lookup_id[lookup*`HIC_ID_W+:`HIC_ID_W];
          default: id = wr1_lookup_id[lookup*`HIC_ID_W+:`HIC_ID_W];
        endcase
        resolved = record;
        if (host_line) begin
          resolved[`HIC_ERR_ID] = id;
        end
      end

      always @(posedge clk) begin
        if (ir_valid[lookup]) begin
          resolved_reg <= resolved;
        end
      end

      assign ir_res_rec[lookup*`HIC_ERR_W+:`HIC_ERR_W] = resolved_reg;
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Error queue
  // ----------------------------------------------------------------------------
  // Lanes 0 to 3 carry failed demand lines, which cannot wait, and lanes 4 to
  // 7 the records of port-answered bursts. A lane takes an entry at its rank
  // among this cycle's records, so the accepted records always fill
  // consecutive entries. The answer lanes are ranked after the line lanes in
  // round robin order, from the lane after the last one admitted, because
  // their room frees one entry at a time and a fixed order would let one
  // channel take every entry.
  reg [`HIC_ERR_W-1:0] err_entry_reg[0:ErrDepth-1];
  reg [ErrPtrW-1:0] err_head_reg;
  reg [ErrPtrW-1:0] err_tail_reg;
  reg [ErrCountW-1:0] err_count_reg;
  reg [GapW-1:0] err_gap_reg;
  reg err_valid_reg;
  reg [`HIC_ERR_W-1:0] err_rec_reg;
  reg [ERR_DROP_W-1:0] err_drop_reg;

  wire [ErrCountW-1:0] err_free = ErrDepth[ErrCountW-1:0] - err_count_reg;
  wire [  ErrCountW-1:0] err_answer_room = (err_free > ErrReserve[ErrCountW-1:0]) ?
      err_free - ErrReserve[ErrCountW-1:0] : {ErrCountW{1'b0}};

  reg [ErrLaneCountW-1:0] err_rank[0:ErrLanes-1];
  reg [ErrLanes-1:0] err_push;
  reg [ErrLaneCountW-1:0] err_push_count;
  reg [ErrLaneCountW-1:0] err_drop_count;
  reg [AnswerW-1:0] answer_first_reg;
  reg [AnswerW-1:0] answer_first_next;
  reg answer_any;

  always @* begin : err_admit
    integer lane;
    integer turn;
    reg [AnswerW-1:0] answer;
    reg [AnswerW:0] answer_lane;
    reg [ErrLaneCountW-1:0] rank;
    rank           = {ErrLaneCountW{1'b0}};
    err_push_count = {ErrLaneCountW{1'b0}};
    err_drop_count = {ErrLaneCountW{1'b0}};

    // failed demand lines in lane order
    for (lane = 0; lane < LineLanes; lane = lane + 1) begin
      err_rank[lane] = rank;
      err_push[lane] = err_lane_valid[lane] && (rank < err_free);
      if (err_lane_valid[lane]) begin
        rank = rank + 1'b1;
      end
      if (err_push[lane]) begin
        err_push_count = err_push_count + 1'b1;
      end else if (err_lane_valid[lane]) begin
        err_drop_count = err_drop_count + 1'b1;
      end
    end

    // Port-answered records in round robin order. One that finds no room
    // waits in its channel, so only failed demand lines are ever dropped.
    answer_first_next = answer_first_reg;
    answer_any = 1'b0;
    for (lane = LineLanes; lane < ErrLanes; lane = lane + 1) begin
      err_rank[lane] = {ErrLaneCountW{1'b0}};
      err_push[lane] = 1'b0;
    end
    for (turn = 0; turn < AnswerLanes; turn = turn + 1) begin
      answer = answer_first_reg + turn[AnswerW-1:0];
      answer_lane = LineLanes[AnswerW:0] + {1'b0, answer};
      err_rank[answer_lane] = rank;
      err_push[answer_lane] = err_lane_valid[answer_lane] && (rank < err_answer_room);
      if (err_lane_valid[answer_lane]) begin
        rank = rank + 1'b1;
      end
      if (err_push[answer_lane]) begin
        err_push_count = err_push_count + 1'b1;
        answer_first_next = answer + 1'b1;
        answer_any = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_first_reg <= {AnswerW{1'b0}};
    end else if (answer_any) begin
      answer_first_reg <= answer_first_next;
    end
  end

  assign answer_taken = err_push[ErrLanes-1:LineLanes];

  wire err_pop = (err_count_reg != {ErrCountW{1'b0}}) && (err_gap_reg == {GapW{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      err_head_reg  <= {ErrPtrW{1'b0}};
      err_tail_reg  <= {ErrPtrW{1'b0}};
      err_count_reg <= {ErrCountW{1'b0}};
      err_gap_reg   <= {GapW{1'b0}};
      err_valid_reg <= 1'b0;
      err_drop_reg  <= {ERR_DROP_W{1'b0}};
    end else begin
      err_tail_reg <= err_tail_reg + err_push_count[ErrPtrW-1:0];
      err_count_reg <= err_count_reg + err_push_count[ErrCountW-1:0] -
          {{(ErrCountW - 1) {1'b0}}, err_pop};
      if (err_pop) begin
        err_head_reg <= err_head_reg + 1'b1;
        err_gap_reg  <= ErrGap[GapW-1:0] - 1'b1;
      end else if (err_gap_reg != {GapW{1'b0}}) begin
        err_gap_reg <= err_gap_reg - 1'b1;
      end
      err_valid_reg <= err_pop;
      err_drop_reg  <= err_drop_count[ERR_DROP_W-1:0];
    end
  end

  // Each entry takes the record of the lane whose rank lands on it. Pushed
  // lanes have distinct ranks, so the records are merged by OR.
  reg [  ErrDepth-1:0] err_write;
  reg [`HIC_ERR_W-1:0] err_write_rec[0:ErrDepth-1];

  always @* begin : err_route
    integer entry;
    integer lane;
    for (entry = 0; entry < ErrDepth; entry = entry + 1) begin
      err_write[entry]     = 1'b0;
      err_write_rec[entry] = {`HIC_ERR_W{1'b0}};
      for (lane = 0; lane < ErrLanes; lane = lane + 1) begin
        if (err_push[lane] &&
            (err_tail_reg + err_rank[lane][ErrPtrW-1:0] == entry[ErrPtrW-1:0])) begin
          err_write[entry] = 1'b1;
          err_write_rec[entry] = err_write_rec[entry] | err_lane_rec[lane*`HIC_ERR_W+:`HIC_ERR_W];
        end
      end
    end
  end

  always @(posedge clk) begin : err_store
    integer entry;
    for (entry = 0; entry < ErrDepth; entry = entry + 1) begin
      if (err_write[entry]) begin
        err_entry_reg[entry] <= err_write_rec[entry];
      end
    end
    if (err_pop) begin
      err_rec_reg <= err_entry_reg[err_head_reg];
    end
  end

  assign err_valid = err_valid_reg;
  assign err_rec   = err_rec_reg;
  assign err_drop  = err_drop_reg;

  // ----------------------------------------------------------------------------
  // Events
  // ----------------------------------------------------------------------------
  // The counter inputs take three increments a cycle. Port-answered bursts on
  // four channels and the lines of a whole burst at each B exceed that, so
  // the excess is carried to later cycles.
  reg [BacklogW-1:0] err_backlog_reg;
  reg [LineBacklogW-1:0] wr_backlog_reg;
  reg [1:0] ev_host_err_reg;
  reg [1:0] ev_rd_lines_reg;
  reg [1:0] ev_wr_lines_reg;

  wire [2:0] host_err_count = {2'b00, channel_error[0]} + {2'b00, channel_error[1]} +
      {2'b00, channel_error[2]} + {2'b00, channel_error[3]};
  wire [BacklogW-1:0] err_total = err_backlog_reg + {{(BacklogW - 3) {1'b0}}, host_err_count};
  wire [1:0] err_out = (err_total > 3) ? 2'd3 : err_total[1:0];

  wire [LineBacklogW-1:0] wr_total = wr_backlog_reg +
      {{(LineBacklogW - `HIC_LEN_W - 1) {1'b0}}, wr0_lines} +
      {{(LineBacklogW - `HIC_LEN_W - 1) {1'b0}}, wr1_lines};
  wire [1:0] wr_out = (wr_total > 3) ? 2'd3 : wr_total[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      err_backlog_reg <= {BacklogW{1'b0}};
      wr_backlog_reg  <= {LineBacklogW{1'b0}};
      ev_host_err_reg <= 2'd0;
      ev_rd_lines_reg <= 2'd0;
      ev_wr_lines_reg <= 2'd0;
    end else begin
      err_backlog_reg <= err_total - {{(BacklogW - 2) {1'b0}}, err_out};
      wr_backlog_reg  <= wr_total - {{(LineBacklogW - 2) {1'b0}}, wr_out};
      ev_host_err_reg <= err_out;
      ev_rd_lines_reg <= {1'b0, rd_line[0]} + {1'b0, rd_line[1]};
      ev_wr_lines_reg <= wr_out;
    end
  end

  assign ev_rd_lines = ev_rd_lines_reg;
  assign ev_wr_lines = ev_wr_lines_reg;
  assign ev_host_err = ev_host_err_reg;

  // ----------------------------------------------------------------------------
  // Status
  // ----------------------------------------------------------------------------
  assign quiet = (err_backlog_reg == {BacklogW{1'b0}}) &&
      (wr_backlog_reg == {LineBacklogW{1'b0}}) && (err_count_reg == {ErrCountW{1'b0}}) &&
      !err_valid_reg && !(|ir_valid_reg);

endmodule
