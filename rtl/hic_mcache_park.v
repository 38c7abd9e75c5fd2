// ============================================================================
// hic_mcache_park.v : parked lookups awaiting a fill or retry
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_park #(
    parameter integer DEPTH = 32,
    parameter integer MSHRS = `HIC_MC_MSHRS
) (
    input wire clk,
    input wire rst_n,

    // pre-assigned free slot per bank
    output wire [`HIC_MC_BANKS-1:0] m_slot_valid,

    // park requests, one per bank
    input wire [              `HIC_MC_BANKS-1:0] s_park_valid,
    input wire [            2*`HIC_MC_BANKS-1:0] s_park_mode,
    input wire [`HIC_MC_BANKS*$clog2(MSHRS)-1:0] s_park_handler,
    input wire [  `HIC_MC_BANKS*`HIC_LINE_W-1:0] s_park_line,
    input wire [   `HIC_MC_BANKS*`HIC_TAG_W-1:0] s_park_tag,
    input wire [              `HIC_MC_BANKS-1:0] s_park_full,

    // handler released by a fill
    input wire                     s_fill_release_valid,
    input wire [$clog2(MSHRS)-1:0] s_fill_release_handler,

    // handler released by a failed fill
    input wire                     s_error_release_valid,
    input wire [$clog2(MSHRS)-1:0] s_error_release_handler,
    input wire [    `HIC_LK_W-1:0] s_error_release_kind,

    // retry wake-up
    input wire s_wake,

    // replay offer, one per bank
    output reg  [            `HIC_MC_BANKS-1:0] m_rp_valid,
    output reg  [`HIC_MC_BANKS*`HIC_LINE_W-1:0] m_rp_line,
    output reg  [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] m_rp_tag,
    output reg  [  `HIC_MC_BANKS*`HIC_LK_W-1:0] m_rp_kind,
    output reg  [            `HIC_MC_BANKS-1:0] m_rp_full,
    input  wire [            `HIC_MC_BANKS-1:0] s_rp_grant,

    // status
    output wire [DEPTH-1:0] m_occupied,
    output wire [DEPTH-1:0] m_waiting
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Banks = `HIC_MC_BANKS;
  localparam integer IndexW = $clog2(DEPTH);
  localparam integer LineW = `HIC_LINE_W;
  localparam integer TagW = `HIC_TAG_W;
  localparam integer HandlerW = $clog2(MSHRS);
  localparam integer LineBankLsb = `HIC_LINE_IN_PAGE_W;

  localparam [1:0] ParkWait = 2'd0;
  localparam [1:0] ParkRetry = 2'd1;
  localparam [1:0] ParkReady = 2'd2;


  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  reg [DEPTH-1:0] valid_reg;
  reg [1:0] mode_reg[0:DEPTH-1];
  reg [HandlerW-1:0] handler_reg[0:DEPTH-1];
  reg [`HIC_LK_W-1:0] kind_reg[0:DEPTH-1];
  reg [LineW-1:0] line_reg[0:DEPTH-1];
  reg [TagW-1:0] tag_reg[0:DEPTH-1];
  reg [DEPTH-1:0] full_reg;

  // --------------------------------------------------------------------------
  // Free slot assignment
  // --------------------------------------------------------------------------
  reg [DEPTH-1:0] free_left;
  reg [IndexW-1:0] assigned[0:Banks-1];
  reg [Banks-1:0] assigned_valid;

  always @(*) begin : slot_assign
    integer bank;
    integer slot;
    free_left = ~valid_reg;
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      assigned[bank] = {IndexW{1'b0}};
      assigned_valid[bank] = |free_left;
      for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
        if (free_left[slot]) assigned[bank] = slot[IndexW-1:0];
      end
      if (assigned_valid[bank]) free_left[assigned[bank]] = 1'b0;
    end
  end

  assign m_slot_valid = assigned_valid;

  // --------------------------------------------------------------------------
  // Replay selection
  // --------------------------------------------------------------------------
  reg [IndexW-1:0] replay_slot[0:Banks-1];

  always @(*) begin : replay_select
    integer bank;
    integer slot;
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      m_rp_valid[bank]  = 1'b0;
      replay_slot[bank] = {IndexW{1'b0}};
      for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
        if (valid_reg[slot] && (mode_reg[slot] == ParkReady) &&
            (line_reg[slot][LineBankLsb+:`HIC_MC_BANK_W] == bank[`HIC_MC_BANK_W-1:0])) begin
          m_rp_valid[bank]  = 1'b1;
          replay_slot[bank] = slot[IndexW-1:0];
        end
      end
      m_rp_line[bank*LineW+:LineW] = line_reg[replay_slot[bank]];
      m_rp_tag[bank*TagW+:TagW] = tag_reg[replay_slot[bank]];
      m_rp_kind[bank*`HIC_LK_W+:`HIC_LK_W] = kind_reg[replay_slot[bank]];
      m_rp_full[bank] = full_reg[replay_slot[bank]];
    end
  end

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------
  // A request parked on a handler in the cycle that handler is released is
  // made ready at once, because the release will not be seen again.
  always @(posedge clk) begin : park_state
    integer bank;
    integer slot;
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        mode_reg[slot]    <= ParkReady;
        handler_reg[slot] <= {HandlerW{1'b0}};
        kind_reg[slot]    <= `HIC_LK_OK;
      end
    end else begin
      // releases and wake-up
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (valid_reg[slot] && (mode_reg[slot] == ParkWait)) begin
          if (s_fill_release_valid && (handler_reg[slot] == s_fill_release_handler)) begin
            mode_reg[slot] <= ParkReady;
          end
          if (s_error_release_valid && (handler_reg[slot] == s_error_release_handler)) begin
            mode_reg[slot] <= ParkReady;
            kind_reg[slot] <= s_error_release_kind;
          end
        end
        if (valid_reg[slot] && (mode_reg[slot] == ParkRetry) && s_wake) begin
          mode_reg[slot] <= ParkReady;
        end
      end

      // replays leave
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        if (s_rp_grant[bank]) begin
          valid_reg[replay_slot[bank]] <= 1'b0;
        end
      end

      // new entries
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        if (s_park_valid[bank]) begin
          valid_reg[assigned[bank]]   <= 1'b1;
          handler_reg[assigned[bank]] <= s_park_handler[bank*HandlerW+:HandlerW];
          kind_reg[assigned[bank]]    <= `HIC_LK_OK;
          mode_reg[assigned[bank]]    <= s_park_mode[bank*2+:2];
          if ((s_park_mode[bank*2+:2] == ParkWait) && s_fill_release_valid &&
              (s_park_handler[bank*HandlerW+:HandlerW] == s_fill_release_handler)) begin
            mode_reg[assigned[bank]] <= ParkReady;
          end
          if ((s_park_mode[bank*2+:2] == ParkWait) && s_error_release_valid &&
              (s_park_handler[bank*HandlerW+:HandlerW] == s_error_release_handler)) begin
            mode_reg[assigned[bank]] <= ParkReady;
            kind_reg[assigned[bank]] <= s_error_release_kind;
          end
          if ((s_park_mode[bank*2+:2] == ParkRetry) && s_wake) begin
            mode_reg[assigned[bank]] <= ParkReady;
          end
        end
      end
    end
  end

  // payload
  always @(posedge clk) begin : park_payload
    integer bank;
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      if (s_park_valid[bank]) begin
        line_reg[assigned[bank]] <= s_park_line[bank*LineW+:LineW];
        tag_reg[assigned[bank]]  <= s_park_tag[bank*TagW+:TagW];
        full_reg[assigned[bank]] <= s_park_full[bank];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  reg [DEPTH-1:0] waiting;

  always @(*) begin : park_waiting
    integer slot;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      waiting[slot] = valid_reg[slot] && (mode_reg[slot] != ParkReady);
    end
  end

  assign m_occupied = valid_reg;
  assign m_waiting  = waiting;

endmodule
