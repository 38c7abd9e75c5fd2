// ============================================================================
// hic_mcache_wbuf.v : metadata write-back buffer with pinned retry
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_wbuf #(
    parameter integer RETRY_CYCLES = 1024,
    parameter integer SETS         = `HIC_MC_SETS,
    parameter integer WBUF         = `HIC_MC_WBUF
) (
    input wire clk,
    input wire rst_n,

    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,

    // allocation
    output wire                      m_free_valid,
    input  wire                      s_alloc_valid,
    input  wire [   `HIC_PAGE_W-1:0] s_alloc_page,
    input  wire [ `HIC_MC_WAY_W-1:0] s_alloc_way,
    input  wire [`HIC_PAYLOAD_W-1:0] s_alloc_payload,
    input  wire                      s_alloc_pinned,
    input  wire                      s_alloc_command,
    input  wire                      s_alloc_no_way,

    // ways rewritten while their write-back may be in flight
    input wire [              `HIC_MC_BANKS-1:0] s_rewrite_valid,
    input wire [ `HIC_MC_BANKS*$clog2(SETS)-1:0] s_rewrite_set,
    input wire [`HIC_MC_BANKS*`HIC_MC_WAY_W-1:0] s_rewrite_way,

    // buffer table
    output wire [              WBUF-1:0] m_active,
    output wire [              WBUF-1:0] m_has_way,
    output wire [              WBUF-1:0] m_pinned,
    output wire [  WBUF*`HIC_PAGE_W-1:0] m_page,
    output wire [WBUF*`HIC_MC_WAY_W-1:0] m_way,

    // metadata write
    output wire                   mw_valid,
    input  wire                   mw_ready,
    output wire [`HIC_LINE_W-1:0] mw_addr,
    output wire [`HIC_DSRC_W-1:0] mw_src,
    output wire [`HIC_DATA_W-1:0] mw_data,
    output wire [`HIC_STRB_W-1:0] mw_strb,
    input  wire                   mbr_valid,
    input  wire [`HIC_DSRC_W-1:0] mbr_src,
    input  wire [            1:0] mbr_resp,

    // error entry to pin in its bank
    output wire [ `HIC_MC_BANKS-1:0] m_pin_valid,
    output wire [  $clog2(SETS)-1:0] m_pin_set,
    output wire [ `HIC_MC_WAY_W-1:0] m_pin_way,
    output wire [`HIC_PAYLOAD_W-1:0] m_pin_payload,
    input  wire [ `HIC_MC_BANKS-1:0] s_pin_ready,

    // write-back done
    output wire [`HIC_MC_BANKS-1:0] m_done_valid,
    output wire [`HIC_MC_BANKS-1:0] m_clean_valid,
    output wire [ $clog2(SETS)-1:0] m_clean_set,
    output wire [`HIC_MC_WAY_W-1:0] m_clean_way,

    // events
    output wire                  m_wake,
    output wire                  m_wb,
    output wire                  m_err_valid,
    output wire [`HIC_ERR_W-1:0] m_err_rec,
    output wire                  m_busy,

    // range command writes
    output wire m_command_busy,
    output wire m_command_ok,
    output wire m_command_fail
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Banks = `HIC_MC_BANKS;
  localparam integer Buffers = WBUF;
  localparam integer BufferW = $clog2(WBUF);
  localparam integer SrcW = `HIC_DSRC_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer WayW = `HIC_MC_WAY_W;
  localparam integer SetW = $clog2(SETS);
  localparam integer EntryW = `HIC_ENTRY_W;
  localparam integer PayloadW = `HIC_PAYLOAD_W;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer TimerW = $clog2(RETRY_CYCLES);

  // The buffer number is padded below the source group, as in the miss
  // handlers.
  localparam [SrcW-1:0] SrcBase = {`HIC_MSRC_WBUF, {(SrcW - 2) {1'b0}}};

  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateSend = 3'd1;
  localparam [2:0] StateWait = 3'd2;
  localparam [2:0] StatePin = 3'd3;
  localparam [2:0] StateHold = 3'd4;


  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  reg [2:0] state_reg[0:Buffers-1];
  reg [PageW-1:0] page_reg[0:Buffers-1];
  reg [WayW-1:0] way_reg[0:Buffers-1];
  reg [Buffers-1:0] retried_reg;
  reg [Buffers-1:0] pinned_reg;
  reg [Buffers-1:0] error_reg;
  reg [Buffers-1:0] logged_reg;
  reg [Buffers-1:0] has_way_reg;
  reg [Buffers-1:0] command_reg;
  reg [Buffers-1:0] stale_reg;

  reg [Buffers-1:0] active;
  reg [Buffers-1:0] send_ready;
  reg [Buffers-1:0] pin_ready;

  genvar view;
  generate
    for (view = 0; view < Buffers; view = view + 1) begin : g_view
      assign m_page[view*PageW+:PageW] = page_reg[view];
      assign m_way[view*WayW+:WayW]    = way_reg[view];
    end
  endgenerate

  always @(*) begin : buffer_status
    integer buffer;
    for (buffer = 0; buffer < Buffers; buffer = buffer + 1) begin
      active[buffer]     = (state_reg[buffer] != StateIdle);
      send_ready[buffer] = (state_reg[buffer] == StateSend);
      pin_ready[buffer]  = (state_reg[buffer] == StatePin);
    end
  end

  assign m_active  = active;
  assign m_has_way = has_way_reg;
  assign m_pinned  = pinned_reg;

  reg [BufferW-1:0] free_pick;
  reg [BufferW-1:0] send_pick;
  reg [BufferW-1:0] pin_pick;

  always @(*) begin : buffer_pick
    integer buffer;
    free_pick = {BufferW{1'b0}};
    send_pick = {BufferW{1'b0}};
    pin_pick  = {BufferW{1'b0}};
    for (buffer = Buffers - 1; buffer >= 0; buffer = buffer - 1) begin
      if (!active[buffer]) free_pick = buffer[BufferW-1:0];
      if (send_ready[buffer]) send_pick = buffer[BufferW-1:0];
      if (pin_ready[buffer]) pin_pick = buffer[BufferW-1:0];
    end
  end

  assign m_free_valid = !(&active);

  // --------------------------------------------------------------------------
  // Payload RAM and reader
  // --------------------------------------------------------------------------
  // One read a cycle serves both the write request and the pin request.
  reg mw_valid_reg;
  reg pin_valid_reg;
  reg read_valid_reg;
  reg read_for_pin_reg;
  reg [BufferW-1:0] read_index_reg;

  wire read_pin = (|pin_ready) && !pin_valid_reg && !(read_valid_reg && read_for_pin_reg);
  wire read_send = !read_pin && (|send_ready) && !mw_valid_reg &&
      !(read_valid_reg && !read_for_pin_reg);
  wire read_start = read_pin || read_send;
  wire [BufferW-1:0] read_index = read_pin ? pin_pick : send_pick;
  wire [PayloadW-1:0] read_payload;

  // The RAM is declared twice as deep as needed so that the wrapper places it
  // in regfile macros, which hold 32 words anyway. The upper half is unused.
  hic_ram_1r1w #(
      .WIDTH(PayloadW),
      .DEPTH(2 * Buffers)
  ) u_payload_ram (
      .clk  (clk),
      .wen  (s_alloc_valid),
      .waddr({1'b0, free_pick}),
      .wdata(s_alloc_payload),
      .ren  (read_start),
      .raddr({1'b0, read_index}),
      .rdata(read_payload)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg   <= 1'b0;
      read_for_pin_reg <= 1'b0;
      read_index_reg   <= {BufferW{1'b0}};
    end else begin
      read_valid_reg   <= read_start;
      read_for_pin_reg <= read_pin;
      read_index_reg   <= read_index;
    end
  end

  wire [PayloadW-1:0] out_payload = error_reg[read_index_reg] ?
      {read_payload[PayloadW-1:`HIC_STATE_W], `HIC_ST_ERROR} : read_payload;
  wire [EntryW-1:0] out_codeword;

  hic_entry_enc u_enc (
      .payload(out_payload),
      .entry  (out_codeword)
  );

  // --------------------------------------------------------------------------
  // Write request
  // --------------------------------------------------------------------------
  wire               load_send = read_valid_reg && !read_for_pin_reg;
  wire [  PageW-1:0] send_page = page_reg[read_index_reg];

  reg  [  LineW-1:0] mw_addr_reg;
  reg  [BufferW-1:0] mw_index_reg;
  reg                mw_odd_reg;
  reg  [ EntryW-1:0] mw_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mw_valid_reg <= 1'b0;
      mw_addr_reg  <= {LineW{1'b0}};
      mw_index_reg <= {BufferW{1'b0}};
      mw_odd_reg   <= 1'b0;
      mw_entry_reg <= {EntryW{1'b0}};
    end else if (load_send) begin
      mw_valid_reg <= 1'b1;
      mw_addr_reg <= {cfg_tt_base, {`HIC_LINE_IN_PAGE_W{1'b0}}} +
          {{(LineW - PageW + 1) {1'b0}}, send_page[PageW-1:1]};
      mw_index_reg <= read_index_reg;
      mw_odd_reg <= send_page[0];
      mw_entry_reg <= out_codeword;
    end else if (mw_ready) begin
      mw_valid_reg <= 1'b0;
    end
  end

  assign mw_valid = mw_valid_reg;
  assign mw_addr  = mw_addr_reg;
  assign mw_src   = SrcBase | {{(SrcW - BufferW) {1'b0}}, mw_index_reg};
  assign mw_data  = mw_odd_reg ? {mw_entry_reg, {EntryW{1'b0}}} : {{EntryW{1'b0}}, mw_entry_reg};
  assign mw_strb  = mw_odd_reg ? {{32{1'b1}}, {32{1'b0}}} : {{32{1'b0}}, {32{1'b1}}};
  assign m_wb     = mw_valid_reg && mw_ready;

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------
  wire response_hit = mbr_valid && (mbr_src[SrcW-1:BufferW] == SrcBase[SrcW-1:BufferW]);
  wire [BufferW-1:0] response_index = mbr_src[BufferW-1:0];
  wire response_ok = !mbr_resp[1];
  wire response_done = response_hit && response_ok;
  // A way rewritten after its payload was taken stays dirty.
  wire clean_done = response_done && has_way_reg[response_index] && !stale_reg[response_index];
  wire [PageW-1:0] done_page = page_reg[response_index];
  wire retry_failed = response_hit && !response_ok && retried_reg[response_index];

  // --------------------------------------------------------------------------
  // Pin request
  // --------------------------------------------------------------------------
  reg [BufferW-1:0] pin_index_reg;
  reg [PayloadW-1:0] pin_payload_reg;
  wire [PageW-1:0] pin_page = page_reg[pin_index_reg];
  wire unused_pin_tag = ^pin_page[PageW-1:2+SetW];
  wire pin_taken = |(s_pin_ready & m_pin_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_valid_reg <= 1'b0;
      pin_index_reg <= {BufferW{1'b0}};
    end else if (read_valid_reg && read_for_pin_reg) begin
      pin_valid_reg <= 1'b1;
      pin_index_reg <= read_index_reg;
    end else if (pin_taken) begin
      pin_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg && read_for_pin_reg) begin
      pin_payload_reg <= out_payload;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < Banks; lane = lane + 1) begin : g_lane
      assign m_pin_valid[lane] = pin_valid_reg &&
          (pin_page[`HIC_MC_BANK_W-1:0] == lane[`HIC_MC_BANK_W-1:0]);
      assign m_done_valid[lane] = response_done && has_way_reg[response_index] &&
          (done_page[`HIC_MC_BANK_W-1:0] == lane[`HIC_MC_BANK_W-1:0]);
      assign m_clean_valid[lane] = clean_done &&
          (done_page[`HIC_MC_BANK_W-1:0] == lane[`HIC_MC_BANK_W-1:0]);
    end
  endgenerate

  assign m_pin_set     = pin_page[2+:SetW];
  assign m_pin_way     = way_reg[pin_index_reg];
  assign m_pin_payload = pin_payload_reg;

  assign m_clean_set   = done_page[2+:SetW];
  assign m_clean_way   = way_reg[response_index];

  // rewrites of ways in the buffer
  reg [Buffers-1:0] rewritten;

  always @(*) begin : rewrite_match
    integer buffer;
    integer bank;
    rewritten = {Buffers{1'b0}};
    for (buffer = 0; buffer < Buffers; buffer = buffer + 1) begin
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        if (s_rewrite_valid[bank] && active[buffer] && has_way_reg[buffer] &&
            (page_reg[buffer][`HIC_MC_BANK_W-1:0] == bank[`HIC_MC_BANK_W-1:0]) &&
            (page_reg[buffer][2+:SetW] == s_rewrite_set[bank*SetW+:SetW]) &&
            (way_reg[buffer] == s_rewrite_way[bank*WayW+:WayW])) begin
          rewritten[buffer] = 1'b1;
        end
      end
    end
  end

  // retry tick
  reg [TimerW-1:0] timer_reg;
  wire tick = (timer_reg == {TimerW{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg <= {TimerW{1'b0}};
    end else begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  always @(posedge clk) begin : entry_state
    integer buffer;
    if (!rst_n) begin
      retried_reg <= {Buffers{1'b0}};
      pinned_reg  <= {Buffers{1'b0}};
      error_reg   <= {Buffers{1'b0}};
      logged_reg  <= {Buffers{1'b0}};
      has_way_reg <= {Buffers{1'b0}};
      command_reg <= {Buffers{1'b0}};
      stale_reg   <= {Buffers{1'b0}};
      for (buffer = 0; buffer < Buffers; buffer = buffer + 1) begin
        state_reg[buffer] <= StateIdle;
        page_reg[buffer]  <= {PageW{1'b0}};
        way_reg[buffer]   <= {WayW{1'b0}};
      end
    end else begin
      stale_reg <= stale_reg | rewritten;
      for (buffer = 0; buffer < Buffers; buffer = buffer + 1) begin
        if ((state_reg[buffer] == StateHold) && tick) begin
          state_reg[buffer] <= StateSend;
        end
      end
      if (s_alloc_valid) begin
        state_reg[free_pick]   <= StateSend;
        page_reg[free_pick]    <= s_alloc_page;
        way_reg[free_pick]     <= s_alloc_way;
        retried_reg[free_pick] <= 1'b0;
        pinned_reg[free_pick]  <= s_alloc_pinned;
        error_reg[free_pick]   <= 1'b0;
        logged_reg[free_pick]  <= 1'b0;
        has_way_reg[free_pick] <= !s_alloc_no_way;
        command_reg[free_pick] <= s_alloc_command;
        stale_reg[free_pick]   <= 1'b0;
      end
      if (read_send) begin
        state_reg[send_pick] <= StateWait;
      end
      if (pin_taken) begin
        state_reg[pin_index_reg] <= StateHold;
      end
      if (retry_failed) begin
        logged_reg[response_index]  <= 1'b1;
        command_reg[response_index] <= 1'b0;
      end
      if (response_hit) begin
        if (response_ok) begin
          state_reg[response_index] <= StateIdle;
        end else if (!retried_reg[response_index]) begin
          state_reg[response_index]   <= StateSend;
          retried_reg[response_index] <= 1'b1;
        end else if (!has_way_reg[response_index]) begin
          // An entry with no cached way has nothing to pin in its bank, so it
          // stays here in the error state and keeps its periodic retry.
          state_reg[response_index]  <= StateHold;
          pinned_reg[response_index] <= 1'b1;
          error_reg[response_index]  <= 1'b1;
        end else if (!pinned_reg[response_index]) begin
          // The DRAM copy is stale from now on, so the cached entry becomes
          // an error entry and stays pinned until a later write succeeds.
          state_reg[response_index]  <= StatePin;
          pinned_reg[response_index] <= 1'b1;
          error_reg[response_index]  <= 1'b1;
        end else begin
          state_reg[response_index] <= StateHold;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  // Only the failure of the first retry is logged, to avoid a record every
  // retry period while DRAM keeps failing.
  assign m_wake = response_done || pin_taken;
  assign m_err_valid = retry_failed && !logged_reg[response_index];
  // A write-back has no host request, so the host fields and info stay zero.
  assign m_err_rec = {
    `HIC_EC_META_WB,
    {`HIC_ID_W{1'b0}},
    1'b0,
    1'b0,
    `HIC_RESP_OKAY,
    done_page,
    {(`HIC_ADDR_W - PageW) {1'b0}},
    24'd0
  };

  assign m_busy = (|active) || mw_valid_reg || pin_valid_reg || read_valid_reg;

  assign m_command_busy = |(active & command_reg);
  assign m_command_ok = response_done && command_reg[response_index];
  assign m_command_fail = retry_failed && command_reg[response_index];

endmodule
