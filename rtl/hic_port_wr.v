// ============================================================================
// hic_port_wr.v : host write channel, write buffer and responses
// ============================================================================

`include "hic_defs.vh"

module hic_port_wr #(
    parameter integer PORT     = 0,
    parameter integer KEY_W    = 12,
    parameter integer PLACES   = 8,
    parameter integer LOOKUPS  = 2,
    parameter integer SLOTS    = `HIC_WR_SLOTS,
    parameter integer RD_SLOTS = `HIC_RD_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                   cfg_enable,
    input wire [`HIC_PAGE_W-1:0] cfg_host_pages,

    // host write address, data and response
    input  wire [  `HIC_ID_W-1:0] s_awid,
    input  wire [`HIC_ADDR_W-1:0] s_awaddr,
    input  wire [ `HIC_LEN_W-1:0] s_awlen,
    input  wire [            2:0] s_awsize,
    input  wire [            1:0] s_awburst,
    input  wire                   s_awvalid,
    output wire                   s_awready,
    input  wire [`HIC_DATA_W-1:0] s_wdata,
    input  wire [`HIC_STRB_W-1:0] s_wstrb,
    input  wire                   s_wvalid,
    output wire                   s_wready,
    output wire [  `HIC_ID_W-1:0] s_bid,
    output wire [            1:0] s_bresp,
    output wire                   s_bvalid,
    input  wire                   s_bready,

    // hazard table
    output wire                           haz_insert,
    output wire [       `HIC_WSLOT_W-1:0] haz_index,
    output wire [              KEY_W-1:0] haz_key,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] haz_low,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] haz_high,
    input  wire [            2*SLOTS-1:0] haz_wait_wr,
    input  wire [         2*RD_SLOTS-1:0] haz_wait_rd,
    input  wire [            2*SLOTS-1:0] release_wr,
    input  wire [         2*RD_SLOTS-1:0] release_rd,
    output wire [              SLOTS-1:0] haz_release,

    // lookup stream
    output wire                   lq_valid,
    input  wire                   lq_ready,
    output wire [`HIC_LINE_W-1:0] lq_line,
    output wire [ `HIC_TAG_W-1:0] lq_tag,
    output wire                   lq_full,

    // completions
    input wire [           4-1:0] pc_valid,
    input wire [4*`HIC_TAG_W-1:0] pc_tag,
    input wire [         4*2-1:0] pc_resp,
    input wire                    br_valid,
    input wire [`HIC_WSLOT_W-1:0] br_slot,
    input wire [             1:0] br_resp,
    input wire                    fb_valid,
    input wire [`HIC_WSLOT_W-1:0] fb_slot,
    input wire                    fb_failed,

    // write data fetch
    input  wire                    wd_req,
    input  wire [`HIC_WSLOT_W-1:0] wd_slot,
    output wire [ `HIC_DATA_W-1:0] wd_data,
    output wire [ `HIC_STRB_W-1:0] wd_strb,

    // tag to ID lookup
    input  wire [LOOKUPS*`HIC_WSLOT_W-1:0] id_slot,
    output wire [   LOOKUPS*`HIC_ID_W-1:0] id_value,

    // errors, events and status
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    input  wire                  err_taken,
    output wire                  line_err_valid,
    output wire [`HIC_ERR_W-1:0] line_err_rec,
    output wire [  `HIC_LEN_W:0] ev_lines,
    output wire                  ev_error,
    output wire                  idle
);

  localparam integer Txns = SLOTS;
  localparam integer Slots = SLOTS;
  localparam integer SlotW = $clog2(SLOTS);
  localparam integer TxnW = SlotW;
  localparam integer PadW = `HIC_WSLOT_W - SlotW;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer WaitWrW = 2 * SLOTS;
  localparam integer WaitRdW = 2 * RD_SLOTS;
  localparam integer PlaceW = $clog2(PLACES);
  localparam integer Lanes = 6;
  localparam integer FarLane = 5;
  localparam integer PageW = `HIC_LINE_W - LineW;
  localparam integer OrderW = TxnW + 1 + LineW + LineW + `HIC_LEN_W;
  localparam integer BufferW = `HIC_STRB_W + `HIC_DATA_W;
  localparam integer FlagW = 2;

  // Tables read only by index are register files, except in a reduced port,
  // where a table of this many bits or fewer would leave a macro nearly empty.
  localparam integer TableFlops = 512;
  localparam [0:0] PortBit = PORT[0:0];

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  // transactions
  reg  [      Txns-1:0] txn_valid_reg;
  reg  [      Txns-1:0] txn_error_reg;
  reg  [      Txns-1:0] txn_data_done_reg;
  reg  [      Txns-1:0] txn_slverr_reg;
  reg  [      Txns-1:0] txn_decerr_reg;
  reg  [ `HIC_ID_W-1:0] txn_id_reg        [  0:Txns-1];
  reg  [`HIC_LEN_W-1:0] txn_len_reg       [  0:Txns-1];
  reg  [           1:0] txn_resp_reg      [  0:Txns-1];

  // line slots
  reg  [     Slots-1:0] slot_free_reg;

  // buffered lines not yet presented
  reg  [     Slots-1:0] slot_ready_reg;
  reg  [     Slots-1:0] slot_clear_reg;
  reg  [     Slots-1:0] slot_full_reg;
  reg  [      TxnW-1:0] slot_txn_reg      [ 0:Slots-1];
  reg  [     LineW-1:0] slot_offset_reg   [ 0:Slots-1];

  // bursts waiting for older bursts to the same lines
  reg  [    PLACES-1:0] place_valid_reg;
  reg  [      TxnW-1:0] place_txn_reg     [0:PLACES-1];
  reg  [   WaitWrW-1:0] place_wait_wr_reg [0:PLACES-1];
  reg  [   WaitRdW-1:0] place_wait_rd_reg [0:PLACES-1];

  // bursts whose lines may be presented
  reg  [      Txns-1:0] txn_clear_reg;

  // W beat position
  reg  [`HIC_LEN_W-1:0] beat_reg;

  // lookup register
  reg                   lq_valid_reg;
  reg  [     LineW-1:0] lq_offset_reg;
  reg  [     SlotW-1:0] lq_slot_reg;
  reg  [      TxnW-1:0] lq_txn_reg;
  reg                   lq_full_reg;

  // B register
  reg                   b_valid_reg;
  reg  [ `HIC_ID_W-1:0] b_id_reg;
  reg  [           1:0] b_resp_reg;
  reg  [  `HIC_LEN_W:0] b_lines_reg;

  // ----------------------------------------------------------------------------
  // Address check
  // ----------------------------------------------------------------------------
  wire                  dec_error;
  wire [           1:0] dec_resp;
  wire [           7:0] dec_code;
  wire [     LineW-1:0] dec_mask;
  wire [     LineW-1:0] dec_low;
  wire [     LineW-1:0] dec_high;

  hic_port_dec u_dec (
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .line_address  (s_awaddr[`HIC_ADDR_W-1:6]),
      .len           (s_awlen),
      .size          (s_awsize),
      .burst         (s_awburst),
      .error         (dec_error),
      .error_resp    (dec_resp),
      .error_code    (dec_code),
      .wrap_mask     (dec_mask),
      .range_low     (dec_low),
      .range_high    (dec_high)
  );

  // ----------------------------------------------------------------------------
  // Slot numbers
  // ----------------------------------------------------------------------------
  // Slot numbers cross the units at their full width. A reduced port uses
  // only the low bits, and the rest are zero.
  wire [SlotW-1:0] br_index = br_slot[SlotW-1:0];
  wire [SlotW-1:0] fb_index = fb_slot[SlotW-1:0];
  wire [SlotW-1:0] wd_index = wd_slot[SlotW-1:0];
  wire unused_slot_high = ^{br_slot, fb_slot, wd_slot, id_slot, pc_tag};

  // ----------------------------------------------------------------------------
  // AW acceptance
  // ----------------------------------------------------------------------------
  wire [Txns-1:0] txn_allocatable = ~txn_valid_reg & ~haz_release;
  wire txn_available;
  wire [TxnW-1:0] new_txn;

  hic_prio_enc #(
      .N(Txns),
      .W(TxnW)
  ) u_new_txn (
      .in   (txn_allocatable),
      .found(txn_available),
      .index(new_txn)
  );

  wire order_full;
  wire place_available;

  // A port-answered burst holds its record here until the error queue takes
  // it, so AW stalls rather than lose a second record behind it. AW waits for
  // a free place whether or not the burst needs one, which keeps s_awready
  // off the hazard compare.
  assign s_awready = rst_n && txn_available && place_available && !order_full && !err_valid;

  wire aw_accept = s_awvalid && s_awready;
  wire aw_real = aw_accept && !dec_error;
  wire aw_error = aw_accept && dec_error;

  // ----------------------------------------------------------------------------
  // Hazard places
  // ----------------------------------------------------------------------------
  // A burst that waits for an older burst to the same lines waits in a place,
  // and its buffered lines stay back while lines of other bursts are
  // presented. Every place whose waits have cleared is released in the same
  // cycle.
  wire [WaitWrW-1:0] aw_wait_wr = haz_wait_wr & ~release_wr;
  wire [WaitRdW-1:0] aw_wait_rd = haz_wait_rd & ~release_rd;
  wire aw_park = aw_real && ((|aw_wait_wr) || (|aw_wait_rd));
  wire [PlaceW-1:0] free_place;

  hic_prio_enc #(
      .N(PLACES),
      .W(PlaceW)
  ) u_free_place (
      .in   (~place_valid_reg),
      .found(place_available),
      .index(free_place)
  );

  reg [PLACES-1:0] place_clear;
  reg [  Txns-1:0] clear_txns;

  always @* begin : place_release
    integer entry;
    clear_txns = {Txns{1'b0}};
    for (entry = 0; entry < PLACES; entry = entry + 1) begin
      place_clear[entry] = place_valid_reg[entry] && ~|place_wait_wr_reg[entry] &&
          ~|place_wait_rd_reg[entry];
      if (place_clear[entry]) begin
        clear_txns = clear_txns | ({{(Txns - 1) {1'b0}}, 1'b1} << place_txn_reg[entry]);
      end
    end
  end

  always @(posedge clk) begin : place_update
    integer entry;
    if (!rst_n) begin
      place_valid_reg <= {PLACES{1'b0}};
      txn_clear_reg   <= {Txns{1'b0}};
      for (entry = 0; entry < PLACES; entry = entry + 1) begin
        place_wait_wr_reg[entry] <= {WaitWrW{1'b0}};
        place_wait_rd_reg[entry] <= {WaitRdW{1'b0}};
      end
    end else begin
      place_valid_reg <= place_valid_reg & ~place_clear;
      txn_clear_reg   <= txn_clear_reg | clear_txns;
      for (entry = 0; entry < PLACES; entry = entry + 1) begin
        place_wait_wr_reg[entry] <= place_wait_wr_reg[entry] & ~release_wr;
        place_wait_rd_reg[entry] <= place_wait_rd_reg[entry] & ~release_rd;
      end
      if (aw_real) begin
        txn_clear_reg[new_txn] <= !aw_park;
      end
      if (aw_park) begin
        place_valid_reg[free_place]   <= 1'b1;
        place_wait_wr_reg[free_place] <= aw_wait_wr;
        place_wait_rd_reg[free_place] <= aw_wait_rd;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_park) begin
      place_txn_reg[free_place] <= new_txn;
    end
  end

  assign haz_insert = aw_real;
  assign haz_index  = {{PadW{1'b0}}, new_txn};
  assign haz_key    = s_awaddr[12+KEY_W-1:12];
  assign haz_low    = dec_low;
  assign haz_high   = dec_high;

  // ----------------------------------------------------------------------------
  // W beats into the write buffer
  // ----------------------------------------------------------------------------
  wire order_empty;

  wire [$clog2(Txns+1)-1:0] order_count;

  wire [OrderW-1:0] order_head;
  wire [TxnW-1:0] order_txn;
  wire order_error;
  wire [LineW-1:0] order_start;
  wire [LineW-1:0] order_mask;
  wire [`HIC_LEN_W-1:0] order_len;

  assign {order_txn, order_error, order_start, order_mask, order_len} = order_head;

  wire slot_available;
  wire [SlotW-1:0] w_slot;

  hic_prio_enc #(
      .N(Slots),
      .W(SlotW)
  ) u_w_slot (
      .in   (slot_free_reg),
      .found(slot_available),
      .index(w_slot)
  );

  assign s_wready = rst_n && !order_empty && (order_error || slot_available);

  wire w_accept = s_wvalid && s_wready;
  wire w_last = (beat_reg == order_len);
  wire w_real = w_accept && !order_error;
  wire w_full = &s_wstrb;
  wire [LineW-1:0] w_sum = order_start + beat_reg[LineW-1:0];
  wire [LineW-1:0] w_offset = (w_sum & order_mask) | (order_start & ~order_mask);

  hic_fifo #(
      .WIDTH(OrderW),
      .DEPTH(Txns)
  ) u_order_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_accept),
      .push_data({new_txn, dec_error, s_awaddr[6+:LineW], dec_mask, s_awlen}),
      .full     (order_full),
      .pop      (w_accept && w_last),
      .pop_data (order_head),
      .empty    (order_empty),
      .count    (order_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {`HIC_LEN_W{1'b0}};
    end else if (w_accept) begin
      beat_reg <= w_last ? {`HIC_LEN_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  wire [BufferW-1:0] buffer_rdata;

  hic_ram_1r1w #(
      .WIDTH(BufferW),
      .DEPTH(Slots)
  ) u_buffer (
      .clk  (clk),
      .wen  (w_real),
      .waddr(w_slot),
      .wdata({s_wstrb, s_wdata}),
      .ren  (wd_req),
      .raddr(wd_index),
      .rdata(buffer_rdata)
  );

  assign wd_strb = buffer_rdata[BufferW-1:`HIC_DATA_W];
  assign wd_data = buffer_rdata[`HIC_DATA_W-1:0];

  // ----------------------------------------------------------------------------
  // Lines into the lookup stream
  // ----------------------------------------------------------------------------
  // A buffered line is presented once its burst is clear of older bursts to
  // the same lines. Lines are picked round robin over the slots, because the
  // hazard table has ordered every line that is presented.
  wire [Slots-1:0] slot_candidate = slot_ready_reg & slot_clear_reg;
  wire [Slots-1:0] slot_grant;
  wire slot_found;
  wire [SlotW-1:0] line_slot;
  wire lq_free = !lq_valid_reg || lq_ready;
  wire issue = slot_found && lq_free;

  hic_rr_arb #(
      .N(Slots)
  ) u_line_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slot_candidate),
      .advance(issue),
      .grant  (slot_grant)
  );

  hic_prio_enc #(
      .N      (Slots),
      .W      (SlotW),
      .ONE_HOT(1)
  ) u_line_slot (
      .in   (slot_grant),
      .found(slot_found),
      .index(line_slot)
  );

  wire [TxnW-1:0] line_txn = slot_txn_reg[line_slot];
  wire [LineW-1:0] line_offset = slot_offset_reg[line_slot];
  wire line_full_strobes = slot_full_reg[line_slot];

  // line state of each slot
  always @(posedge clk) begin : slot_line_update
    integer slot;
    if (!rst_n) begin
      slot_ready_reg <= {Slots{1'b0}};
      slot_clear_reg <= {Slots{1'b0}};
    end else begin
      for (slot = 0; slot < Slots; slot = slot + 1) begin
        slot_clear_reg[slot] <= slot_clear_reg[slot] ||
            (slot_ready_reg[slot] && clear_txns[slot_txn_reg[slot]]);
      end
      if (issue) begin
        slot_ready_reg[line_slot] <= 1'b0;
      end
      if (w_real) begin
        slot_ready_reg[w_slot] <= 1'b1;
        slot_clear_reg[w_slot] <= txn_clear_reg[order_txn] || clear_txns[order_txn];
      end
    end
  end

  always @(posedge clk) begin
    if (w_real) begin
      slot_txn_reg[w_slot]    <= order_txn;
      slot_offset_reg[w_slot] <= w_offset;
      slot_full_reg[w_slot]   <= w_full;
    end
  end

  // The page of every burst is kept by transaction in a register file and
  // read again in every cycle that a lookup is held, because RAM data is only
  // valid in the cycle after its read.
  wire [PageW-1:0] lq_page;

  hic_ram_1r1w #(
      .WIDTH     (PageW),
      .DEPTH     (Txns),
      .FLOP_LIMIT(TableFlops)
  ) u_page_table (
      .clk  (clk),
      .wen  (aw_real),
      .waddr(new_txn),
      .wdata(s_awaddr[`HIC_ADDR_W-1:12]),
      .ren  (issue || !lq_free),
      .raddr(lq_free ? line_txn : lq_txn_reg),
      .rdata(lq_page)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      lq_valid_reg <= 1'b0;
    end else if (lq_free) begin
      lq_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      lq_offset_reg <= line_offset;
      lq_slot_reg   <= line_slot;
      lq_txn_reg    <= line_txn;
      lq_full_reg   <= line_full_strobes;
    end
  end

  assign lq_valid = lq_valid_reg;
  assign lq_line  = {lq_page, lq_offset_reg};
  assign lq_tag   = {PortBit, 1'b1, 1'b0, {PadW{1'b0}}, lq_slot_reg};
  assign lq_full  = lq_full_reg;

  // ----------------------------------------------------------------------------
  // Completions
  // ----------------------------------------------------------------------------
  // Any downstream error reaches the host as SLVERR and EXOKAY as OKAY.
  wire br_failed = br_resp[1];
  wire [1:0] br_host_resp = br_failed ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;
  wire [1:0] fb_host_resp = fb_failed ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;

  // lane 0 is the B return, lanes 1 to 4 the completions without an access,
  // lane 5 the far B
  reg [Lanes-1:0] lane_hit;
  reg [Lanes*SlotW-1:0] lane_slots;
  reg [Lanes*FlagW-1:0] lane_flags;

  always @* begin : lane_select
    integer lane;
    reg [1:0] resp;
    lane_hit[0] = br_valid;
    lane_slots[0+:SlotW] = br_index;
    lane_hit[FarLane] = fb_valid;
    lane_slots[FarLane*SlotW+:SlotW] = fb_index;
    for (lane = 1; lane < FarLane; lane = lane + 1) begin
      lane_hit[lane] = pc_valid[lane-1] &&
          (pc_tag[(lane-1)*`HIC_TAG_W+`HIC_TAG_PORT] == PortBit) &&
          pc_tag[(lane-1)*`HIC_TAG_W+`HIC_TAG_WRITE];
      lane_slots[lane*SlotW+:SlotW] = pc_tag[(lane-1)*`HIC_TAG_W+:SlotW];
    end
    for (lane = 0; lane < Lanes; lane = lane + 1) begin
      if (lane == 0) begin
        resp = br_host_resp;
      end else if (lane == FarLane) begin
        resp = fb_host_resp;
      end else begin
        resp = pc_resp[(lane-1)*2+:2];
      end
      lane_flags[lane*FlagW+:FlagW] = {resp == `HIC_RESP_SLVERR, resp == `HIC_RESP_DECERR};
    end
  end

  wire [Lanes*TxnW-1:0] lane_txns;
  wire [Slots-1:0] slot_done;
  wire [Slots-1:0] slot_done_data;
  wire [Txns*FlagW-1:0] txn_done_flags;
  wire [Txns-1:0] txn_finish;
  wire [Txns-1:0] txn_empty;
  wire [LOOKUPS*TxnW-1:0] lookup_txns;
  wire [LOOKUPS*SlotW-1:0] lookup_slots;

  genvar lookup;
  generate
    for (lookup = 0; lookup < LOOKUPS; lookup = lookup + 1) begin : g_lookup_slot
      assign lookup_slots[lookup*SlotW+:SlotW] = id_slot[lookup*`HIC_WSLOT_W+:SlotW];
    end
  endgenerate

  hic_port_cpl #(
      .LANES  (Lanes),
      .SLOTS  (Slots),
      .COUNT_W(LineW + 1),
      .FLAG_W (FlagW),
      .DATA_W (1),
      .LOOKUPS(LOOKUPS)
  ) u_cpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .bind_valid (w_real),
      .bind_slot  (w_slot),
      .bind_txn   (order_txn),
      .open_valid (aw_accept),
      .open_txn   (new_txn),
      .open_lines ({1'b0, s_awlen[LineW-1:0]} + 1'b1),
      .txn_live   (txn_valid_reg & ~txn_error_reg),
      .lane_hit   (lane_hit),
      .lane_slots (lane_slots),
      .lane_flag  (lane_flags),
      .lane_data  ({Lanes{1'b0}}),
      .lookup_slot(lookup_slots),
      .lookup_txn (lookup_txns),
      .lane_txns  (lane_txns),
      .slot_done  (slot_done),
      .slot_data  (slot_done_data),
      .txn_flag   (txn_done_flags),
      .txn_finish (txn_finish),
      .txn_empty  (txn_empty),
      .release_txn(haz_release)
  );

  wire unused_completion = ^{slot_done_data, lane_txns[FarLane*TxnW-1:TxnW]};

  // ----------------------------------------------------------------------------
  // B channel
  // ----------------------------------------------------------------------------
  wire [Txns-1:0] head_of_id;
  wire [Txns-1:0] complete = (txn_error_reg & txn_data_done_reg) | (~txn_error_reg & txn_empty);
  wire [Txns-1:0] pick_grant;

  wire [Txns-1:0] eligible = txn_valid_reg & head_of_id & complete;
  wire b_open = !b_valid_reg || s_bready;
  wire pick_any;
  wire b_load = b_open && pick_any;
  wire [TxnW-1:0] pick_txn;
  wire [Txns-1:0] rr_grant;

  // A burst finished by a far completion takes the next B slot ahead of the
  // round robin, so its response follows the far response within a fixed
  // number of cycles whatever the downstream write traffic. One far
  // completion arrives a cycle, so one register holds it. A burst that is not
  // yet the head of its ID leaves the register and waits for the round robin.
  reg far_next_valid_reg;
  reg [TxnW-1:0] far_next_txn_reg;

  wire [TxnW-1:0] far_txn = lane_txns[FarLane*TxnW+:TxnW];
  wire far_finish = lane_hit[FarLane] && txn_finish[far_txn];
  wire far_first = far_next_valid_reg && eligible[far_next_txn_reg];
  wire [Txns-1:0] far_grant = {{(Txns - 1) {1'b0}}, 1'b1} << far_next_txn_reg;

  assign pick_grant = far_first ? far_grant : rr_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      far_next_valid_reg <= 1'b0;
    end else if (far_finish && (!far_next_valid_reg || b_open)) begin
      far_next_valid_reg <= 1'b1;
    end else if (b_open) begin
      far_next_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (far_finish && (!far_next_valid_reg || b_open)) begin
      far_next_txn_reg <= far_txn;
    end
  end

  hic_prio_enc #(
      .N      (Txns),
      .W      (TxnW),
      .ONE_HOT(1)
  ) u_pick_index (
      .in   (pick_grant),
      .found(pick_any),
      .index(pick_txn)
  );

  wire [1:0] pick_resp = txn_error_reg[pick_txn] ? txn_resp_reg[pick_txn] :
      txn_slverr_reg[pick_txn] ? `HIC_RESP_SLVERR :
      txn_decerr_reg[pick_txn] ? `HIC_RESP_DECERR : `HIC_RESP_OKAY;
  wire b_pop = b_valid_reg && s_bready;

  hic_rr_arb #(
      .N(Txns)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(b_load && !far_first),
      .grant  (rr_grant)
  );

  // IDs of the live transactions, for the list tails
  wire [Txns*`HIC_ID_W-1:0] txn_ids;
  wire [Txns-1:0] order_peek;

  genvar txn;
  generate
    for (txn = 0; txn < Txns; txn = txn + 1) begin : g_txn_id
      assign txn_ids[txn*`HIC_ID_W+:`HIC_ID_W] = txn_id_reg[txn];
    end
  endgenerate

  hic_port_idq #(
      .ENTRIES(Txns),
      .INDEX_W(TxnW)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_id   (txn_ids),
      .alloc_valid(aw_accept),
      .alloc_index(new_txn),
      .alloc_id   (s_awid),
      .free_valid (b_load),
      .free_index (pick_txn),
      .peek_index ({TxnW{1'b0}}),
      .peek_next  (order_peek),
      .head       (head_of_id)
  );

  // B responses are picked only among list heads.
  wire unused_peek = ^order_peek;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_open) begin
      b_valid_reg <= |eligible;
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_id_reg    <= txn_id_reg[pick_txn];
      b_resp_reg  <= pick_resp;
      b_lines_reg <= {1'b0, txn_len_reg[pick_txn]} + 1'b1;
    end
  end

  assign s_bvalid = b_valid_reg && rst_n;
  assign s_bid    = b_id_reg;
  assign s_bresp  = b_resp_reg;

  // ----------------------------------------------------------------------------
  // Transaction and slot tables
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      txn_valid_reg     <= {Txns{1'b0}};
      txn_data_done_reg <= {Txns{1'b0}};
      slot_free_reg     <= {Slots{1'b1}};
    end else begin
      slot_free_reg <= slot_free_reg | slot_done;

      if (aw_accept) begin
        txn_valid_reg[new_txn]     <= 1'b1;
        txn_data_done_reg[new_txn] <= 1'b0;
      end
      if (w_accept && w_last && order_error) begin
        txn_data_done_reg[order_txn] <= 1'b1;
      end
      if (w_real) begin
        slot_free_reg[w_slot] <= 1'b0;
      end
      if (b_load) begin
        txn_valid_reg[pick_txn] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : table_data
    integer entry;
    for (entry = 0; entry < Txns; entry = entry + 1) begin
      txn_slverr_reg[entry] <= txn_slverr_reg[entry] | txn_done_flags[entry*FlagW+1];
      txn_decerr_reg[entry] <= txn_decerr_reg[entry] | txn_done_flags[entry*FlagW];
    end
    if (aw_accept) begin
      txn_error_reg[new_txn]  <= dec_error;
      txn_id_reg[new_txn]     <= s_awid;
      txn_len_reg[new_txn]    <= s_awlen;
      txn_resp_reg[new_txn]   <= dec_resp;
      txn_slverr_reg[new_txn] <= 1'b0;
      txn_decerr_reg[new_txn] <= 1'b0;
    end
  end

  // tag to ID lookup
  generate
    for (lookup = 0; lookup < LOOKUPS; lookup = lookup + 1) begin : g_lookup
      assign id_value[lookup*`HIC_ID_W+:`HIC_ID_W] = txn_id_reg[lookup_txns[lookup*TxnW+:TxnW]];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Records
  // ----------------------------------------------------------------------------
  // The host line of every slot is written when its lookup is taken and kept
  // for the record of a failed write.
  wire [`HIC_LINE_W-1:0] failed_line;
  wire line_failed = br_valid && br_failed;

  hic_ram_1r1w #(
      .WIDTH     (`HIC_LINE_W),
      .DEPTH     (Slots),
      .FLOP_LIMIT(TableFlops)
  ) u_line_table (
      .clk  (clk),
      .wen  (lq_valid_reg && lq_ready),
      .waddr(lq_slot_reg),
      .wdata(lq_line),
      .ren  (line_failed),
      .raddr(br_index),
      .rdata(failed_line)
  );

  hic_port_rec #(
      .PORT (PORT),
      .WRITE(1)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .answer_valid  (aw_error),
      .answer_code   (dec_code),
      .answer_resp   (dec_resp),
      .answer_id     (s_awid),
      .answer_addr   (s_awaddr),
      .answer_len    (s_awlen),
      .answer_size   (s_awsize),
      .answer_burst  (s_awburst),
      .failed_valid  (line_failed),
      .failed_id     (txn_id_reg[lane_txns[0+:TxnW]]),
      .failed_resp   (br_resp),
      .failed_line   (failed_line),
      .err_valid     (err_valid),
      .err_rec       (err_rec),
      .err_taken     (err_taken),
      .line_err_valid(line_err_valid),
      .line_err_rec  (line_err_rec),
      .ev_error      (ev_error)
  );

  // ----------------------------------------------------------------------------
  // Events and status
  // ----------------------------------------------------------------------------
  assign ev_lines = b_pop ? b_lines_reg : {(`HIC_LEN_W + 1) {1'b0}};
  assign idle = !(|txn_valid_reg) && !lq_valid_reg && !b_valid_reg && order_empty && !err_valid &&
      !line_err_valid;

endmodule
