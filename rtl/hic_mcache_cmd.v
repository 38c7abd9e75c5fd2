// ============================================================================
// hic_mcache_cmd.v : INIT and FLUSH walkers of the metadata cache
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_cmd (
    input wire clk,
    input wire rst_n,

    // range command
    input  wire                   mc_cmd_valid,
    output wire                   mc_cmd_ready,
    input  wire                   mc_cmd_flush,
    input  wire [`HIC_PAGE_W-1:0] mc_cmd_page,
    input  wire [`HIC_PAGE_W-1:0] mc_cmd_count,
    output wire                   mc_cmd_done,
    output wire [            1:0] mc_cmd_status,
    output wire [`HIC_PAGE_W-1:0] mc_cmd_result,

    // steps into the bank pipelines
    output reg  [              `HIC_MC_BANKS-1:0] m_step_valid,
    output wire [    `HIC_MC_BANKS*`HIC_OP_W-1:0] m_step_code,
    output reg  [  `HIC_MC_BANKS*`HIC_LINE_W-1:0] m_step_line,
    output reg  [`HIC_MC_BANKS*`HIC_MC_WAY_W-1:0] m_step_way,
    input  wire [              `HIC_MC_BANKS-1:0] s_step_grant,

    // way state rows of the set each bank walks
    output wire [`HIC_MC_BANKS*`HIC_MC_SET_W-1:0] m_walk_set,
    input  wire [ `HIC_MC_BANKS*`HIC_MC_WAYS-1:0] s_walk_valid,
    input  wire [ `HIC_MC_BANKS*`HIC_MC_WAYS-1:0] s_walk_dirty,
    input  wire [ `HIC_MC_BANKS*`HIC_MC_WAYS-1:0] s_walk_pinned,

    // progress of the steps
    input wire [`HIC_MC_BANKS-1:0] s_bank_busy,
    input wire [`HIC_MC_BANKS-1:0] s_bank_error,
    input wire                     s_wbuf_busy,
    input wire                     s_wbuf_ok,
    input wire                     s_wbuf_fail,

    output wire m_busy
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Banks = `HIC_MC_BANKS;
  localparam integer Ways = `HIC_MC_WAYS;
  localparam integer WayW = `HIC_MC_WAY_W;
  localparam integer SetW = `HIC_MC_SET_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer CodeW = `HIC_OP_W;
  localparam integer LineSetLsb = `HIC_LINE_IN_PAGE_W + 2;

  // request codes of the bank pipeline for command steps
  localparam [CodeW-1:0] CodeInit = 3'd5;
  localparam [CodeW-1:0] CodeFlush = 3'd6;

  localparam [1:0] StateIdle = 2'd0;
  localparam [1:0] StateWalk = 2'd1;
  localparam [1:0] StateDone = 2'd2;

  localparam [1:0] StatusOk = 2'd0;
  localparam [1:0] StatusError = 2'd2;

  // --------------------------------------------------------------------------
  // Command state
  // --------------------------------------------------------------------------
  reg [1:0] state_reg;
  reg flush_reg;
  reg [PageW-1:0] page_reg;
  reg [PageW-1:0] left_reg;
  reg error_reg;
  reg [PageW-1:0] result_reg;
  reg [SetW-1:0] set_reg[0:Banks-1];
  reg [Ways-1:0] sent_reg[0:Banks-1];
  reg [Banks-1:0] walked_reg;

  wire start = mc_cmd_valid && (state_reg == StateIdle);
  wire walking = (state_reg == StateWalk);

  // --------------------------------------------------------------------------
  // Steps
  // --------------------------------------------------------------------------
  reg [Ways-1:0] candidates[0:Banks-1];
  reg [Ways-1:0] pinned_dirty[0:Banks-1];
  reg [WayW-1:0] first_way[0:Banks-1];
  reg [Banks-1:0] set_finished;

  // INIT reads the set row of its page, FLUSH the set each bank walks
  wire [SetW-1:0] init_set = page_reg[`HIC_MC_BANK_W+:SetW];

  // A page whose set has every way pinned cannot take its zero entry, so it
  // is skipped and the command ends with ERROR.
  wire [`HIC_MC_BANK_W-1:0] init_bank = page_reg[`HIC_MC_BANK_W-1:0];
  wire [Ways-1:0] init_row_pinned = s_walk_pinned[init_bank*Ways+:Ways];
  wire init_pinned = !flush_reg && (&init_row_pinned);
  wire init_skip = walking && (left_reg != {PageW{1'b0}}) && init_pinned;

  genvar lane;
  generate
    for (lane = 0; lane < Banks; lane = lane + 1) begin : g_lane
      assign m_walk_set[lane*SetW+:SetW] = flush_reg ? set_reg[lane] : init_set;
      assign m_step_code[lane*CodeW+:CodeW] = flush_reg ? CodeFlush : CodeInit;
    end
  endgenerate

  always @(*) begin : step_select
    integer bank;
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      candidates[bank] = s_walk_valid[bank*Ways+:Ways] & s_walk_dirty[bank*Ways+:Ways] &
          ~s_walk_pinned[bank*Ways+:Ways] & ~sent_reg[bank];
      pinned_dirty[bank] = s_walk_valid[bank*Ways+:Ways] & s_walk_dirty[bank*Ways+:Ways] &
          s_walk_pinned[bank*Ways+:Ways];
      first_way[bank] = lowest_way(candidates[bank]);
      set_finished[bank] = walking && flush_reg && !walked_reg[bank] &&
          (candidates[bank] == {Ways{1'b0}});

      m_step_valid[bank] = 1'b0;
      m_step_line[bank*LineW+:LineW] = {page_reg, {`HIC_LINE_IN_PAGE_W{1'b0}}};
      m_step_way[bank*WayW+:WayW] = first_way[bank];
      if (flush_reg) begin
        m_step_valid[bank] = walking && !walked_reg[bank] && (candidates[bank] != {Ways{1'b0}});
        m_step_line[bank*LineW+:LineW] = {
          {(LineW - SetW - LineSetLsb) {1'b0}},
          set_reg[bank],
          bank[`HIC_MC_BANK_W-1:0],
          {`HIC_LINE_IN_PAGE_W{1'b0}}
        };
      end else begin
        m_step_valid[bank] = walking && (left_reg != {PageW{1'b0}}) && !init_pinned &&
            (page_reg[`HIC_MC_BANK_W-1:0] == bank[`HIC_MC_BANK_W-1:0]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Walk state
  // --------------------------------------------------------------------------
  wire walk_over = flush_reg ? (&walked_reg) : (left_reg == {PageW{1'b0}});
  wire settled = walk_over && !(|s_bank_busy) && !s_wbuf_busy;
  wire pinned_seen = walking && flush_reg && (|(pinned_dirty[0] | pinned_dirty[1] |
      pinned_dirty[2] | pinned_dirty[3]));

  always @(posedge clk) begin : walk_state
    integer bank;
    if (!rst_n) begin
      state_reg  <= StateIdle;
      flush_reg  <= 1'b0;
      page_reg   <= {PageW{1'b0}};
      left_reg   <= {PageW{1'b0}};
      error_reg  <= 1'b0;
      result_reg <= {PageW{1'b0}};
      walked_reg <= {Banks{1'b0}};
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        set_reg[bank]  <= {SetW{1'b0}};
        sent_reg[bank] <= {Ways{1'b0}};
      end
    end else begin
      case (state_reg)
        StateIdle: begin
          if (start) begin
            state_reg  <= StateWalk;
            flush_reg  <= mc_cmd_flush;
            page_reg   <= mc_cmd_page;
            left_reg   <= mc_cmd_flush ? {PageW{1'b0}} : mc_cmd_count;
            error_reg  <= 1'b0;
            result_reg <= {PageW{1'b0}};
            walked_reg <= {Banks{1'b0}};
            for (bank = 0; bank < Banks; bank = bank + 1) begin
              set_reg[bank]  <= {SetW{1'b0}};
              sent_reg[bank] <= {Ways{1'b0}};
            end
          end
        end
        StateWalk: begin
          if (settled) state_reg <= StateDone;
        end
        default: state_reg <= StateIdle;
      endcase

      if (walking) begin
        if (!flush_reg && ((|(m_step_valid & s_step_grant)) || init_skip)) begin
          page_reg <= page_reg + 1'b1;
          left_reg <= left_reg - 1'b1;
        end
        for (bank = 0; bank < Banks; bank = bank + 1) begin
          if (m_step_valid[bank] && s_step_grant[bank] && flush_reg) begin
            sent_reg[bank] <= sent_reg[bank] | ({{(Ways - 1) {1'b0}}, 1'b1} << first_way[bank]);
          end
          if (set_finished[bank]) begin
            sent_reg[bank] <= {Ways{1'b0}};
            set_reg[bank]  <= set_reg[bank] + 1'b1;
            if (&set_reg[bank]) walked_reg[bank] <= 1'b1;
          end
        end
        if ((|s_bank_error) || s_wbuf_fail || pinned_seen || init_skip) error_reg <= 1'b1;
        if (s_wbuf_ok) result_reg <= result_reg + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  assign mc_cmd_ready  = state_reg == StateIdle;
  assign mc_cmd_done   = state_reg == StateDone;
  assign mc_cmd_status = error_reg ? StatusError : StatusOk;
  assign mc_cmd_result = result_reg;
  assign m_busy        = (state_reg != StateIdle);

  function automatic [WayW-1:0] lowest_way;
    input [Ways-1:0] ways;
    integer position;
    begin
      lowest_way = {WayW{1'b0}};
      for (position = Ways - 1; position >= 0; position = position - 1) begin
        if (ways[position]) lowest_way = position[WayW-1:0];
      end
    end
  endfunction

endmodule
