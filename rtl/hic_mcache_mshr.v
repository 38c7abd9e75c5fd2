// ============================================================================
// hic_mcache_mshr.v : metadata cache miss handlers and fill path
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_mshr #(
    parameter integer SETS  = `HIC_MC_SETS,
    parameter integer MSHRS = `HIC_MC_MSHRS
) (
    input wire clk,
    input wire rst_n,

    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,

    // allocation, one per bank at a pre-assigned handler
    output wire [              `HIC_MC_BANKS-1:0] m_free_valid,
    output reg  [`HIC_MC_BANKS*$clog2(MSHRS)-1:0] m_free_handler,
    input  wire [              `HIC_MC_BANKS-1:0] s_alloc_valid,
    input  wire [  `HIC_MC_BANKS*`HIC_PAGE_W-1:0] s_alloc_page,
    input  wire [`HIC_MC_BANKS*`HIC_MC_WAY_W-1:0] s_alloc_way,
    input  wire [              `HIC_MC_BANKS-1:0] s_alloc_wait,

    // victim write-back answered, or its way pinned
    input wire [`HIC_MC_BANKS-1:0] s_victim_done_valid,
    input wire [ $clog2(SETS)-1:0] s_victim_done_set,
    input wire [`HIC_MC_WAY_W-1:0] s_victim_done_way,
    input wire [`HIC_MC_BANKS-1:0] s_victim_pin_valid,
    input wire [ $clog2(SETS)-1:0] s_victim_pin_set,
    input wire [`HIC_MC_WAY_W-1:0] s_victim_pin_way,

    // release after the fill reached its bank
    input wire [              `HIC_MC_BANKS-1:0] s_release_valid,
    input wire [`HIC_MC_BANKS*$clog2(MSHRS)-1:0] s_release_handler,

    // handler table
    output wire [              MSHRS-1:0] m_active,
    output wire [  MSHRS*`HIC_PAGE_W-1:0] m_page,
    output wire [MSHRS*`HIC_MC_WAY_W-1:0] m_way,

    // metadata read
    output wire                   mr_valid,
    input  wire                   mr_ready,
    output wire [`HIC_LINE_W-1:0] mr_addr,
    output wire [`HIC_DSRC_W-1:0] mr_src,
    input  wire                   mrr_valid,
    input  wire [`HIC_DSRC_W-1:0] mrr_src,
    input  wire [`HIC_DATA_W-1:0] mrr_data,
    input  wire [            1:0] mrr_resp,

    // fill offer
    output wire [`HIC_MC_BANKS-1:0] m_fill_valid,
    output wire [$clog2(MSHRS)-1:0] m_fill_handler,
    output wire [  `HIC_PAGE_W-1:0] m_fill_page,
    output wire [`HIC_MC_WAY_W-1:0] m_fill_way,
    output wire                     m_fill_dirty,
    output wire                     m_fill_cancel,
    input  wire [`HIC_MC_BANKS-1:0] s_fill_grant,
    output wire [ `HIC_ENTRY_W-1:0] m_fill_data,

    // failed fill
    output wire                     m_error_release_valid,
    output wire [$clog2(MSHRS)-1:0] m_error_release_handler,
    output wire [    `HIC_LK_W-1:0] m_error_release_kind,

    // events
    output wire                  m_corr,
    output wire                  m_uncorr,
    output wire                  m_err_valid,
    output wire [`HIC_ERR_W-1:0] m_err_rec,
    output wire                  m_busy
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Banks = `HIC_MC_BANKS;
  localparam integer Handlers = MSHRS;
  localparam integer HandlerW = $clog2(MSHRS);
  localparam integer SrcW = `HIC_DSRC_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer WayW = `HIC_MC_WAY_W;
  localparam integer EntryW = `HIC_ENTRY_W;
  localparam integer PayloadW = `HIC_PAYLOAD_W;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer SetW = $clog2(SETS);

  // The source group sits in the top bits of the ID, and the handler number
  // is padded below it when there are fewer than 16 handlers.
  localparam [SrcW-1:0] SrcBase = {`HIC_MSRC_MSHR, {(SrcW - 2) {1'b0}}};

  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateRead = 3'd1;
  localparam [2:0] StateWait = 3'd2;
  localparam [2:0] StateFilled = 3'd3;
  localparam [2:0] StateFilling = 3'd4;


  // --------------------------------------------------------------------------
  // Handler table
  // --------------------------------------------------------------------------
  reg [2:0] state_reg[0:Handlers-1];
  reg [PageW-1:0] page_reg[0:Handlers-1];
  reg [WayW-1:0] way_reg[0:Handlers-1];
  reg [Handlers-1:0] dirty_reg;
  reg [Handlers-1:0] victim_wait_reg;
  reg [Handlers-1:0] cancel_reg;

  reg [Handlers-1:0] active;
  reg [Handlers-1:0] read_ready;
  reg [Handlers-1:0] fill_ready;

  genvar view;
  generate
    for (view = 0; view < Handlers; view = view + 1) begin : g_view
      assign m_page[view*PageW+:PageW] = page_reg[view];
      assign m_way[view*WayW+:WayW]    = way_reg[view];
    end
  endgenerate

  always @(*) begin : handler_status
    integer handler;
    for (handler = 0; handler < Handlers; handler = handler + 1) begin
      active[handler]     = (state_reg[handler] != StateIdle);
      read_ready[handler] = (state_reg[handler] == StateRead);
      fill_ready[handler] = (state_reg[handler] == StateFilled) && !victim_wait_reg[handler];
    end
  end

  assign m_active = active;

  // --------------------------------------------------------------------------
  // Free handler assignment
  // --------------------------------------------------------------------------
  // Bank k takes the (k+1)-th lowest free handler. Each handler's count of
  // free handlers below it is a thermometer code from a log-depth prefix,
  // so the four picks are made side by side rather than one after another.
  localparam integer PrefixLevels = $clog2(Handlers);

  // sum of two thermometer counts, saturated at Banks
  function automatic [Banks-1:0] count_add;
    input [Banks-1:0] left;
    input [Banks-1:0] right;
    integer left_bit;
    integer right_bit;
    begin
      count_add = left | right;
      for (left_bit = 0; left_bit < Banks; left_bit = left_bit + 1) begin
        for (right_bit = 0; left_bit + right_bit + 1 < Banks; right_bit = right_bit + 1) begin
          count_add[left_bit+right_bit+1] = count_add[left_bit+right_bit+1] |
              (left[left_bit] & right[right_bit]);
        end
      end
    end
  endfunction

  wire [Handlers-1:0] free = ~active;
  reg [Handlers*Banks-1:0] free_upto;
  reg [Handlers*Banks-1:0] free_below;
  reg [Banks-1:0] free_valid;

  always @(*) begin : free_count
    integer level;
    integer handler;
    for (handler = 0; handler < Handlers; handler = handler + 1) begin
      free_upto[handler*Banks+:Banks] = {{(Banks - 1) {1'b0}}, free[handler]};
    end
    for (level = 0; level < PrefixLevels; level = level + 1) begin
      for (handler = Handlers - 1; handler >= (1 << level); handler = handler - 1) begin
        free_upto[handler*Banks+:Banks] = count_add(free_upto[handler*Banks+:Banks],
                                                    free_upto[(handler-(1<<level))*Banks+:Banks]);
      end
    end
    free_below = {free_upto[(Handlers-1)*Banks-1:0], {Banks{1'b0}}};
  end

  always @(*) begin : free_pick
    integer bank;
    integer handler;
    reg [Banks-1:0] below;
    reg taken;
    for (bank = 0; bank < Banks; bank = bank + 1) begin
      m_free_handler[bank*HandlerW+:HandlerW] = {HandlerW{1'b0}};
      free_valid[bank] = free_upto[(Handlers-1)*Banks+bank];
      for (handler = 0; handler < Handlers; handler = handler + 1) begin
        below = free_below[handler*Banks+:Banks];
        taken = free[handler] && !below[bank] && ((bank == 0) || below[(bank+Banks-1)%Banks]);
        if (taken) begin
          m_free_handler[bank*HandlerW+:HandlerW] = m_free_handler[bank*HandlerW+:HandlerW] |
              handler[HandlerW-1:0];
        end
      end
    end
  end

  assign m_free_valid = free_valid;

  // --------------------------------------------------------------------------
  // Read request
  // --------------------------------------------------------------------------
  reg                mr_valid_reg;
  reg [   LineW-1:0] mr_addr_reg;
  reg [HandlerW-1:0] mr_handler_reg;
  reg [HandlerW-1:0] read_pick;

  always @(*) begin : read_select
    integer handler;
    read_pick = {HandlerW{1'b0}};
    for (handler = Handlers - 1; handler >= 0; handler = handler - 1) begin
      if (read_ready[handler]) read_pick = handler[HandlerW-1:0];
    end
  end

  wire read_load = (|read_ready) && (!mr_valid_reg || mr_ready);
  wire [LineW-1:0] read_addr = {cfg_tt_base, {`HIC_LINE_IN_PAGE_W{1'b0}}} +
      {{(LineW - PageW + 1) {1'b0}}, page_reg[read_pick][PageW-1:1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      mr_valid_reg   <= 1'b0;
      mr_addr_reg    <= {LineW{1'b0}};
      mr_handler_reg <= {HandlerW{1'b0}};
    end else if (read_load) begin
      mr_valid_reg   <= 1'b1;
      mr_addr_reg    <= read_addr;
      mr_handler_reg <= read_pick;
    end else if (mr_ready) begin
      mr_valid_reg <= 1'b0;
    end
  end

  assign mr_valid = mr_valid_reg;
  assign mr_addr  = mr_addr_reg;
  assign mr_src   = SrcBase | {{(SrcW - HandlerW) {1'b0}}, mr_handler_reg};

  // --------------------------------------------------------------------------
  // Response capture, check and encode
  // --------------------------------------------------------------------------
  reg r1_valid_reg;
  reg [HandlerW-1:0] r1_handler_reg;
  reg r1_failed_reg;
  reg [EntryW-1:0] r1_entry_reg;

  reg r2_valid_reg;
  reg [HandlerW-1:0] r2_handler_reg;
  reg r2_failed_reg;
  reg [PayloadW-1:0] r2_payload_reg;
  reg r2_single_reg;
  reg r2_double_reg;

  wire response_hit = mrr_valid && (mrr_src[SrcW-1:HandlerW] == SrcBase[SrcW-1:HandlerW]);
  wire [HandlerW-1:0] response_handler = mrr_src[HandlerW-1:0];
  wire odd_page = page_reg[response_handler][0];

  wire [PayloadW-1:0] r1_payload;
  wire [PayloadW-1:0] r1_raw_payload;
  wire r1_any_error;
  wire r1_single;
  wire r1_double;

  hic_entry_dec u_dec (
      .entry       (r1_entry_reg),
      .payload     (r1_payload),
      .raw_payload (r1_raw_payload),
      .any_error   (r1_any_error),
      .single_error(r1_single),
      .double_error(r1_double)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= response_hit;
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (response_hit) begin
      r1_handler_reg <= response_handler;
      r1_failed_reg  <= mrr_resp[1];
      r1_entry_reg   <= odd_page ? mrr_data[EntryW+:EntryW] : mrr_data[0+:EntryW];
    end
    if (r1_valid_reg) begin
      r2_handler_reg <= r1_handler_reg;
      r2_failed_reg  <= r1_failed_reg;
      r2_payload_reg <= r1_payload;
      r2_single_reg  <= r1_single;
      r2_double_reg  <= r1_double;
    end
  end

  wire unused_raw = ^{r1_raw_payload, r1_any_error};

  // EXOKAY is taken as OKAY, only SLVERR and DECERR fail a fill
  wire fill_error = r2_valid_reg && r2_failed_reg;
  wire fill_broken = r2_valid_reg && !fill_error && r2_double_reg;
  wire fill_good = r2_valid_reg && !fill_error && !r2_double_reg;
  wire [EntryW-1:0] fill_codeword;

  hic_entry_enc u_enc (
      .payload(r2_payload_reg),
      .entry  (fill_codeword)
  );

  // --------------------------------------------------------------------------
  // Fill data and offer
  // --------------------------------------------------------------------------
  reg [HandlerW-1:0] fill_pick;

  always @(*) begin : fill_select
    integer handler;
    fill_pick = {HandlerW{1'b0}};
    for (handler = Handlers - 1; handler >= 0; handler = handler - 1) begin
      if (fill_ready[handler]) fill_pick = handler[HandlerW-1:0];
    end
  end

  wire fill_any = |fill_ready;
  wire fill_taken = |s_fill_grant;

  // The RAM is declared twice as deep as needed so that the wrapper places it
  // in regfile macros, which hold 32 words anyway. The upper half is unused.
  hic_ram_1r1w #(
      .WIDTH(EntryW),
      .DEPTH(2 * Handlers)
  ) u_fill_ram (
      .clk  (clk),
      .wen  (fill_good),
      .waddr({1'b0, r2_handler_reg}),
      .wdata(fill_codeword),
      .ren  (fill_taken),
      .raddr({1'b0, fill_pick}),
      .rdata(m_fill_data)
  );

  genvar lane;
  generate
    for (lane = 0; lane < Banks; lane = lane + 1) begin : g_fill_lane
      assign m_fill_valid[lane] = fill_any &&
          (page_reg[fill_pick][`HIC_MC_BANK_W-1:0] == lane[`HIC_MC_BANK_W-1:0]);
    end
  endgenerate

  assign m_fill_handler = fill_pick;
  assign m_fill_page    = page_reg[fill_pick];
  assign m_fill_way     = way_reg[fill_pick];
  assign m_fill_dirty   = dirty_reg[fill_pick];
  assign m_fill_cancel  = cancel_reg[fill_pick];

  // --------------------------------------------------------------------------
  // Victim write-back wait
  // --------------------------------------------------------------------------
  // A fill whose victim is being written back holds until that write-back
  // answers. When it fails twice the victim is pinned in the way, and the
  // fill is dropped so that its requests choose another victim.
  reg [Handlers-1:0] victim_done;
  reg [Handlers-1:0] victim_pinned;

  always @(*) begin : victim_match
    integer bank;
    integer handler;
    for (handler = 0; handler < Handlers; handler = handler + 1) begin
      victim_done[handler]   = 1'b0;
      victim_pinned[handler] = 1'b0;
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        if ((page_reg[handler][`HIC_MC_BANK_W-1:0] == bank[`HIC_MC_BANK_W-1:0]) &&
            s_victim_done_valid[bank] && (page_reg[handler][2+:SetW] == s_victim_done_set) &&
            (way_reg[handler] == s_victim_done_way)) begin
          victim_done[handler] = 1'b1;
        end
        if ((page_reg[handler][`HIC_MC_BANK_W-1:0] == bank[`HIC_MC_BANK_W-1:0]) &&
            s_victim_pin_valid[bank] && (page_reg[handler][2+:SetW] == s_victim_pin_set) &&
            (way_reg[handler] == s_victim_pin_way)) begin
          victim_pinned[handler] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : victim_state
    integer bank;
    integer handler;
    if (!rst_n) begin
      victim_wait_reg <= {Handlers{1'b0}};
      cancel_reg      <= {Handlers{1'b0}};
    end else begin
      for (handler = 0; handler < Handlers; handler = handler + 1) begin
        if (victim_wait_reg[handler] && (victim_done[handler] || victim_pinned[handler])) begin
          victim_wait_reg[handler] <= 1'b0;
          cancel_reg[handler]      <= victim_pinned[handler];
        end
      end
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        if (s_alloc_valid[bank]) begin
          victim_wait_reg[m_free_handler[bank*HandlerW+:HandlerW]] <= s_alloc_wait[bank];
          cancel_reg[m_free_handler[bank*HandlerW+:HandlerW]]      <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handler state
  // --------------------------------------------------------------------------
  always @(posedge clk) begin : handler_state
    integer bank;
    integer handler;
    if (!rst_n) begin
      dirty_reg <= {Handlers{1'b0}};
      for (handler = 0; handler < Handlers; handler = handler + 1) begin
        state_reg[handler] <= StateIdle;
        page_reg[handler]  <= {PageW{1'b0}};
        way_reg[handler]   <= {WayW{1'b0}};
      end
    end else begin
      for (bank = 0; bank < Banks; bank = bank + 1) begin
        if (s_alloc_valid[bank]) begin
          state_reg[m_free_handler[bank*HandlerW+:HandlerW]] <= StateRead;
          page_reg[m_free_handler[bank*HandlerW+:HandlerW]]  <= s_alloc_page[bank*PageW+:PageW];
          way_reg[m_free_handler[bank*HandlerW+:HandlerW]]   <= s_alloc_way[bank*WayW+:WayW];
        end
        if (s_release_valid[bank]) begin
          state_reg[s_release_handler[bank*HandlerW+:HandlerW]] <= StateIdle;
        end
      end
      if (read_load) begin
        state_reg[read_pick] <= StateWait;
      end
      if (fill_good) begin
        state_reg[r2_handler_reg] <= StateFilled;
        dirty_reg[r2_handler_reg] <= r2_single_reg;
      end
      if (fill_error || fill_broken) begin
        state_reg[r2_handler_reg] <= StateIdle;
      end
      if (fill_taken) begin
        state_reg[fill_pick] <= StateFilling;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  assign m_error_release_valid = fill_error || fill_broken;
  assign m_error_release_handler = r2_handler_reg;
  assign m_error_release_kind = fill_error ? `HIC_LK_FILL_ERR : `HIC_LK_UNCORR;

  assign m_corr = fill_good && r2_single_reg;
  assign m_uncorr = fill_broken;
  assign m_err_valid = fill_error || fill_broken;
  assign m_err_rec = {
    fill_error ? `HIC_EC_META_FILL : `HIC_EC_META_UNC,
    {`HIC_ID_W{1'b0}},
    1'b0,
    1'b0,
    `HIC_RESP_SLVERR,
    page_reg[r2_handler_reg],
    {(`HIC_ADDR_W - PageW) {1'b0}},
    24'd0
  };

  assign m_busy = (|active) || r1_valid_reg || r2_valid_reg || mr_valid_reg;

endmodule
