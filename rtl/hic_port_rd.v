// ============================================================================
// hic_port_rd.v : host read channel, line split and responses
// ============================================================================

`include "hic_defs.vh"

module hic_port_rd #(
    parameter integer PORT       = 0,
    parameter integer KEY_W      = 12,
    parameter integer PEND_DEPTH = 8,
    parameter integer PLACES     = 8,
    parameter integer LOOKUPS    = 2,
    parameter integer SLOTS      = `HIC_RD_SLOTS,
    parameter integer WR_SLOTS   = `HIC_WR_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                   cfg_enable,
    input wire [`HIC_PAGE_W-1:0] cfg_host_pages,

    // host read address and data
    input  wire [  `HIC_ID_W-1:0] s_arid,
    input  wire [`HIC_ADDR_W-1:0] s_araddr,
    input  wire [ `HIC_LEN_W-1:0] s_arlen,
    input  wire [            2:0] s_arsize,
    input  wire [            1:0] s_arburst,
    input  wire                   s_arvalid,
    output wire                   s_arready,
    output wire [  `HIC_ID_W-1:0] s_rid,
    output wire [`HIC_DATA_W-1:0] s_rdata,
    output wire [            1:0] s_rresp,
    output wire                   s_rlast,
    output wire                   s_rvalid,
    input  wire                   s_rready,

    // hazard table
    output wire                           haz_insert,
    output wire [        `HIC_SLOT_W-1:0] haz_index,
    output wire [              KEY_W-1:0] haz_key,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] haz_low,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] haz_high,
    input  wire [         2*WR_SLOTS-1:0] haz_wait_wr,
    input  wire [         2*WR_SLOTS-1:0] release_wr,
    output wire [              SLOTS-1:0] haz_release,

    // lookup stream
    output wire                   lq_valid,
    input  wire                   lq_ready,
    output wire [`HIC_LINE_W-1:0] lq_line,
    output wire [ `HIC_TAG_W-1:0] lq_tag,

    // completions
    input wire [           4-1:0] pc_valid,
    input wire [4*`HIC_TAG_W-1:0] pc_tag,
    input wire [         4*2-1:0] pc_resp,
    input wire [           4-1:0] pc_zero,
    input wire                    rr_valid,
    input wire [ `HIC_SLOT_W-1:0] rr_slot,
    input wire [ `HIC_DATA_W-1:0] rr_data,
    input wire [             1:0] rr_resp,

    // forwarded line, taken when no downstream return lands
    input  wire                   fr_valid,
    output wire                   fr_ready,
    input  wire [`HIC_SLOT_W-1:0] fr_slot,
    input  wire [`HIC_DATA_W-1:0] fr_data,
    input  wire                   fr_failed,

    // tag to ID lookup
    input  wire [LOOKUPS*`HIC_SLOT_W-1:0] id_slot,
    output wire [  LOOKUPS*`HIC_ID_W-1:0] id_value,

    // errors, events and status
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    input  wire                  err_taken,
    output wire                  line_err_valid,
    output wire [`HIC_ERR_W-1:0] line_err_rec,
    output wire                  ev_line,
    output wire                  ev_error,
    output wire                  idle
);

  localparam integer Txns = SLOTS;
  localparam integer Slots = SLOTS;
  localparam integer SlotW = $clog2(SLOTS);
  localparam integer TxnW = SlotW;
  localparam integer PadW = `HIC_SLOT_W - SlotW;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer WaitW = 2 * WR_SLOTS;
  localparam integer PendW = $clog2(PEND_DEPTH);
  localparam integer PlaceW = $clog2(PLACES);
  localparam integer Lanes = 5;
  localparam integer DataW = 3;

  // Tables read only by index are register files, except in a reduced port,
  // where a table of this many bits or fewer would leave a macro nearly empty.
  localparam integer TableFlops = 512;
  localparam [0:0] PortBit = PORT[0:0];

  // A forwarded line that has waited ForwardWait cycles behind downstream
  // returns stops the issue of new lines, so the returns in flight drain and
  // leave the read buffer port free for it.
  localparam integer ForwardWait = 16;
  localparam integer ForwardAgeW = $clog2(ForwardWait + 1);

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  // transactions
  reg  [       Txns-1:0] txn_valid_reg;
  reg  [       Txns-1:0] txn_error_reg;
  reg  [       Txns-1:0] txn_split_reg;
  reg  [       Txns-1:0] txn_long_reg;
  reg  [       Txns-1:0] txn_bound_reg;
  reg  [       Txns-1:0] txn_first_ready_reg;
  reg  [  `HIC_ID_W-1:0] txn_id_reg          [      0:Txns-1];
  reg  [ `HIC_LEN_W-1:0] txn_len_reg         [      0:Txns-1];
  reg  [            1:0] txn_resp_reg        [      0:Txns-1];
  reg  [      SlotW-1:0] txn_first_slot_reg  [      0:Txns-1];

  // line slots
  reg  [      Slots-1:0] slot_free_reg;
  reg  [      Slots-1:0] slot_ready_reg;
  reg  [      Slots-1:0] slot_first_reg;
  reg  [      Slots-1:0] slot_zero_reg;
  reg  [            1:0] slot_resp_reg       [     0:Slots-1];
  reg  [      SlotW-1:0] slot_next_reg       [     0:Slots-1];

  // bursts free to present lines, in order
  reg  [       TxnW-1:0] pend_txn_reg        [0:PEND_DEPTH-1];
  reg  [`HIC_LINE_W-1:0] pend_line_reg       [0:PEND_DEPTH-1];
  reg  [      LineW-1:0] pend_mask_reg       [0:PEND_DEPTH-1];
  reg  [      LineW-1:0] pend_len_reg        [0:PEND_DEPTH-1];
  reg  [      PendW-1:0] pend_head_reg;
  reg  [      PendW-1:0] pend_tail_reg;
  reg  [        PendW:0] pend_count_reg;
  reg  [      LineW-1:0] split_beat_reg;
  reg  [      SlotW-1:0] previous_slot_reg;

  // bursts waiting for older bursts to the same lines
  reg  [     PLACES-1:0] place_valid_reg;
  reg  [       TxnW-1:0] place_txn_reg       [    0:PLACES-1];
  reg  [`HIC_LINE_W-1:0] place_line_reg      [    0:PLACES-1];
  reg  [      LineW-1:0] place_mask_reg      [    0:PLACES-1];
  reg  [      LineW-1:0] place_len_reg       [    0:PLACES-1];
  reg  [  `HIC_ID_W-1:0] place_id_reg        [    0:PLACES-1];
  reg  [      WaitW-1:0] place_wait_reg      [    0:PLACES-1];
  reg  [     PLACES-1:0] place_older_reg     [    0:PLACES-1];

  // lookup register
  reg                    lq_valid_reg;
  reg  [`HIC_LINE_W-1:0] lq_line_reg;
  reg  [      SlotW-1:0] lq_slot_reg;

  // response engine
  reg                    cur_active_reg;
  reg  [       TxnW-1:0] cur_txn_reg;
  reg  [      SlotW-1:0] cur_slot_reg;
  reg  [ `HIC_LEN_W-1:0] cur_left_reg;
  reg                    cur_wait_reg;
  reg                    cur_error_reg;
  reg  [            1:0] cur_resp_reg;
  reg  [  `HIC_ID_W-1:0] cur_id_reg;

  // ----------------------------------------------------------------------------
  // Address check
  // ----------------------------------------------------------------------------
  wire                   dec_error;
  wire [            1:0] dec_resp;
  wire [            7:0] dec_code;
  wire [      LineW-1:0] dec_mask;
  wire [      LineW-1:0] dec_low;
  wire [      LineW-1:0] dec_high;

  hic_port_dec u_dec (
      .cfg_enable    (cfg_enable),
      .cfg_host_pages(cfg_host_pages),
      .line_address  (s_araddr[`HIC_ADDR_W-1:6]),
      .len           (s_arlen),
      .size          (s_arsize),
      .burst         (s_arburst),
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
  wire [SlotW-1:0] rr_index = rr_slot[SlotW-1:0];
  wire [SlotW-1:0] fr_index = fr_slot[SlotW-1:0];
  wire unused_slot_high = ^{rr_slot, fr_slot, id_slot, pc_tag};

  // ----------------------------------------------------------------------------
  // AR acceptance
  // ----------------------------------------------------------------------------
  // A burst whose release from its ID list is still pending is not reused.
  wire [Txns-1:0] order_free_bit;
  wire [Txns-1:0] txn_allocatable = ~txn_valid_reg & ~haz_release & ~order_free_bit;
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

  wire pend_full = (pend_count_reg == PEND_DEPTH[PendW:0]);

  // ----------------------------------------------------------------------------
  // Hazard places
  // ----------------------------------------------------------------------------
  // A burst that waits for an older burst to the same lines, or that follows
  // such a burst of its own ID, waits in a place, so bursts of other IDs pass
  // it. Bursts of one ID still present their lines in acceptance order,
  // because a burst that took line slots ahead of an older one of its ID
  // could not answer before it and could leave it no slot.
  wire [PLACES-1:0] place_same_id;
  wire [PLACES-1:0] place_clear;

  genvar place;
  generate
    for (place = 0; place < PLACES; place = place + 1) begin : g_place
      assign place_same_id[place] = place_valid_reg[place] && (place_id_reg[place] == s_arid);
      assign place_clear[place] = place_valid_reg[place] && ~|place_wait_reg[place] &&
          ~|place_older_reg[place];
    end
  endgenerate

  wire place_available;
  wire [PlaceW-1:0] free_place;

  hic_prio_enc #(
      .N(PLACES),
      .W(PlaceW)
  ) u_free_place (
      .in   (~place_valid_reg),
      .found(place_available),
      .index(free_place)
  );

  wire place_ready;
  wire [PlaceW-1:0] ready_place;

  hic_prio_enc #(
      .N(PLACES),
      .W(PlaceW)
  ) u_ready_place (
      .in   (place_clear),
      .found(place_ready),
      .index(ready_place)
  );

  // A cleared place joins the queue in a cycle that takes no AR, so the queue
  // has one push a cycle. AR waits for a free place whether or not the burst
  // needs one, which keeps s_arready off the hazard compare.
  wire place_leave = place_ready && !pend_full;
  wire [PLACES-1:0] leave_bit = place_leave ?
      {{(PLACES - 1) {1'b0}}, 1'b1} << ready_place : {PLACES{1'b0}};

  // A port-answered burst holds its record here until the error queue takes
  // it, so AR stalls rather than lose a second record behind it.
  assign s_arready = rst_n && txn_available && !pend_full && place_available && !place_ready &&
      !err_valid;

  wire ar_accept = s_arvalid && s_arready;
  wire [Txns-1:0] accept_bit = ar_accept ? {{(Txns - 1) {1'b0}}, 1'b1} << new_txn :
      {Txns{1'b0}};
  wire ar_real = ar_accept && !dec_error;
  wire ar_error = ar_accept && dec_error;

  // A burst of more lines than the port has slots gets its last slot only
  // from the beats it has sent, so it starts its beats before it is split.
  wire ar_long = ({1'b0, s_arlen[LineW-1:0]} >= Slots[LineW:0]);

  wire [WaitW-1:0] ar_wait = haz_wait_wr & ~release_wr;
  wire ar_park = ar_real && ((|ar_wait) || (|place_same_id));
  wire ar_go = ar_real && !ar_park;

  assign haz_insert = ar_real;
  assign haz_index  = {{PadW{1'b0}}, new_txn};
  assign haz_key    = s_araddr[12+KEY_W-1:12];
  assign haz_low    = dec_low;
  assign haz_high   = dec_high;

  // ----------------------------------------------------------------------------
  // Line split
  // ----------------------------------------------------------------------------
  // An idle port takes a new burst straight from the AR channel, so its first
  // line is in the lookup register at the end of the handshake cycle.
  wire head_from_input = (pend_count_reg == {(PendW + 1) {1'b0}});
  wire head_valid = head_from_input ? ar_go : 1'b1;
  wire [TxnW-1:0] head_txn = head_from_input ? new_txn : pend_txn_reg[pend_head_reg];
  wire [`HIC_LINE_W-1:0] head_line = head_from_input ? s_araddr[`HIC_ADDR_W-1:6] :
      pend_line_reg[pend_head_reg];
  wire [LineW-1:0] head_mask = head_from_input ? dec_mask : pend_mask_reg[pend_head_reg];
  wire [LineW-1:0] head_len = head_from_input ? s_arlen[LineW-1:0] : pend_len_reg[pend_head_reg];
  wire [LineW-1:0] head_beat = head_from_input ? {LineW{1'b0}} : split_beat_reg;

  wire slot_available;
  wire [SlotW-1:0] issue_slot;

  hic_prio_enc #(
      .N(Slots),
      .W(SlotW)
  ) u_issue_slot (
      .in   (slot_free_reg),
      .found(slot_available),
      .index(issue_slot)
  );

  wire lq_free = !lq_valid_reg || lq_ready;
  wire forward_starved;
  wire issue = head_valid && slot_available && lq_free && !forward_starved;
  wire issue_last = (head_beat == head_len);
  wire [LineW-1:0] issue_sum = head_line[LineW-1:0] + head_beat;
  wire [LineW-1:0] issue_offset = (issue_sum & head_mask) | (head_line[LineW-1:0] & ~head_mask);

  wire pend_push = (ar_go && !(head_from_input && issue && issue_last)) || place_leave;
  wire pend_pop = issue && issue_last && !head_from_input;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_head_reg  <= {PendW{1'b0}};
      pend_tail_reg  <= {PendW{1'b0}};
      pend_count_reg <= {(PendW + 1) {1'b0}};
      split_beat_reg <= {LineW{1'b0}};
    end else begin
      if (pend_push) begin
        pend_tail_reg <= pend_tail_reg + 1'b1;
      end
      if (pend_pop) begin
        pend_head_reg <= pend_head_reg + 1'b1;
      end
      if (pend_push && !pend_pop) begin
        pend_count_reg <= pend_count_reg + 1'b1;
      end else if (pend_pop && !pend_push) begin
        pend_count_reg <= pend_count_reg - 1'b1;
      end
      if (issue) begin
        split_beat_reg <= issue_last ? {LineW{1'b0}} : head_beat + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pend_push && place_leave) begin
      pend_txn_reg[pend_tail_reg]  <= place_txn_reg[ready_place];
      pend_line_reg[pend_tail_reg] <= place_line_reg[ready_place];
      pend_mask_reg[pend_tail_reg] <= place_mask_reg[ready_place];
      pend_len_reg[pend_tail_reg]  <= place_len_reg[ready_place];
    end else if (pend_push) begin
      pend_txn_reg[pend_tail_reg]  <= new_txn;
      pend_line_reg[pend_tail_reg] <= s_araddr[`HIC_ADDR_W-1:6];
      pend_mask_reg[pend_tail_reg] <= dec_mask;
      pend_len_reg[pend_tail_reg]  <= s_arlen[LineW-1:0];
    end
    if (issue) begin
      previous_slot_reg <= issue_slot;
    end
  end

  // place state
  always @(posedge clk) begin : place_update
    integer entry;
    if (!rst_n) begin
      place_valid_reg <= {PLACES{1'b0}};
      for (entry = 0; entry < PLACES; entry = entry + 1) begin
        place_wait_reg[entry]  <= {WaitW{1'b0}};
        place_older_reg[entry] <= {PLACES{1'b0}};
      end
    end else begin
      place_valid_reg <= place_valid_reg & ~leave_bit;
      for (entry = 0; entry < PLACES; entry = entry + 1) begin
        place_wait_reg[entry]  <= place_wait_reg[entry] & ~release_wr;
        place_older_reg[entry] <= place_older_reg[entry] & ~leave_bit;
      end
      if (ar_park) begin
        place_valid_reg[free_place] <= 1'b1;
        place_wait_reg[free_place]  <= ar_wait;
        place_older_reg[free_place] <= place_same_id;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_park) begin
      place_txn_reg[free_place]  <= new_txn;
      place_line_reg[free_place] <= s_araddr[`HIC_ADDR_W-1:6];
      place_mask_reg[free_place] <= dec_mask;
      place_len_reg[free_place]  <= s_arlen[LineW-1:0];
      place_id_reg[free_place]   <= s_arid;
    end
  end

  // lookup register
  always @(posedge clk) begin
    if (!rst_n) begin
      lq_valid_reg <= 1'b0;
    end else if (lq_free) begin
      lq_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      lq_line_reg <= {head_line[`HIC_LINE_W-1:LineW], issue_offset};
      lq_slot_reg <= issue_slot;
    end
  end

  assign lq_valid = lq_valid_reg;
  assign lq_line  = lq_line_reg;
  assign lq_tag   = {PortBit, 1'b0, {PadW{1'b0}}, lq_slot_reg};

  // ----------------------------------------------------------------------------
  // Completions
  // ----------------------------------------------------------------------------
  // A forwarded line uses the return lane whenever no downstream return
  // lands, so the read buffer keeps one write port.
  wire rr_failed = rr_resp[1];
  wire ret_valid = rr_valid || fr_valid;
  wire [SlotW-1:0] ret_slot = rr_valid ? rr_index : fr_index;
  wire ret_failed = rr_valid ? rr_failed : fr_failed;

  assign fr_ready = !rr_valid;

  // The line data is selected by the forwarded line taken, not by rr_valid,
  // so the 512 loads of the data select stay off rr_valid and the return
  // lane's control path.
  wire fr_taken = fr_valid && !rr_valid;
  wire [`HIC_DATA_W-1:0] ret_data = fr_taken ? fr_data : rr_data;

  // forwarded line age
  reg [ForwardAgeW-1:0] forward_age_reg;

  assign forward_starved = (forward_age_reg == ForwardWait[ForwardAgeW-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      forward_age_reg <= {ForwardAgeW{1'b0}};
    end else if (!fr_valid || fr_ready) begin
      forward_age_reg <= {ForwardAgeW{1'b0}};
    end else if (!forward_starved) begin
      forward_age_reg <= forward_age_reg + 1'b1;
    end
  end

  // Any error reaches the host as SLVERR and EXOKAY as OKAY.
  wire [1:0] ret_host_resp = ret_failed ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;

  // lane 0 is the return lane, lanes 1 to 4 the completions without data
  reg [Lanes-1:0] lane_hit;
  reg [Lanes*SlotW-1:0] lane_slots;
  reg [Lanes-1:0] lane_first;
  reg [Lanes*DataW-1:0] lane_data;

  always @* begin : lane_select
    integer lane;
    reg [SlotW-1:0] slot;
    lane_hit[0] = ret_valid;
    lane_slots[0+:SlotW] = ret_slot;
    lane_data[0+:DataW] = {ret_host_resp, 1'b0};
    for (lane = 1; lane < Lanes; lane = lane + 1) begin
      lane_hit[lane] = pc_valid[lane-1] &&
          (pc_tag[(lane-1)*`HIC_TAG_W+`HIC_TAG_PORT] == PortBit) &&
          !pc_tag[(lane-1)*`HIC_TAG_W+`HIC_TAG_WRITE];
      lane_slots[lane*SlotW+:SlotW] = pc_tag[(lane-1)*`HIC_TAG_W+:SlotW];
      lane_data[lane*DataW+:DataW] = {pc_resp[(lane-1)*2+:2], pc_zero[lane-1]};
    end
    for (lane = 0; lane < Lanes; lane = lane + 1) begin
      slot = lane_slots[lane*SlotW+:SlotW];
      lane_first[lane] = slot_first_reg[slot];
    end
  end

  wire [Lanes*TxnW-1:0] lane_txns;
  wire [Slots-1:0] slot_done;
  wire [Slots*DataW-1:0] slot_done_data;
  wire [Txns-1:0] txn_first_done;
  wire [Txns-1:0] txn_finish;
  wire [Txns-1:0] txn_empty;
  wire [LOOKUPS*TxnW-1:0] lookup_txns;
  wire [LOOKUPS*SlotW-1:0] lookup_slots;

  genvar lookup;
  generate
    for (lookup = 0; lookup < LOOKUPS; lookup = lookup + 1) begin : g_lookup_slot
      assign lookup_slots[lookup*SlotW+:SlotW] = id_slot[lookup*`HIC_SLOT_W+:SlotW];
    end
  endgenerate

  hic_port_cpl #(
      .LANES  (Lanes),
      .SLOTS  (Slots),
      .COUNT_W(LineW + 1),
      .FLAG_W (1),
      .DATA_W (DataW),
      .LOOKUPS(LOOKUPS)
  ) u_cpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .bind_valid (issue),
      .bind_slot  (issue_slot),
      .bind_txn   (head_txn),
      .open_valid (ar_accept),
      .open_txn   (new_txn),
      .open_lines ({1'b0, s_arlen[LineW-1:0]} + 1'b1),
      .txn_live   (txn_valid_reg & ~txn_error_reg),
      .lane_hit   (lane_hit),
      .lane_slots (lane_slots),
      .lane_flag  (lane_first),
      .lane_data  (lane_data),
      .lookup_slot(lookup_slots),
      .lookup_txn (lookup_txns),
      .lane_txns  (lane_txns),
      .slot_done  (slot_done),
      .slot_data  (slot_done_data),
      .txn_flag   (txn_first_done),
      .txn_finish (txn_finish),
      .txn_empty  (txn_empty),
      .release_txn(haz_release)
  );

  wire unused_completion = ^{txn_finish, txn_empty, lane_txns[Lanes*TxnW-1:TxnW]};

  // ----------------------------------------------------------------------------
  // Response engine
  // ----------------------------------------------------------------------------
  // The round robin over all bursts picks one into a register ahead of its
  // use, so the pick and the burst tables are read in different cycles. A
  // burst in the pick register or being served is not offered again. The
  // next burst of the ID in service is offered before it heads its list,
  // because it cannot leave the pick register before the burst ahead of it
  // has sent its last beat, and so bursts of one ID still go back to back.
  reg pick_valid_reg;
  reg [TxnW-1:0] pick_txn_reg;

  wire [Txns-1:0] txn_one = {{(Txns - 1) {1'b0}}, 1'b1};
  wire [Txns-1:0] held_pick = pick_valid_reg ? txn_one << pick_txn_reg : {Txns{1'b0}};
  wire [Txns-1:0] held_current = cur_active_reg ? txn_one << cur_txn_reg : {Txns{1'b0}};
  wire [Txns-1:0] head_of_id;
  wire [Txns-1:0] service_next;
  wire service_valid = cur_active_reg || pick_valid_reg;
  wire [TxnW-1:0] service_txn = cur_active_reg ? cur_txn_reg : pick_txn_reg;
  wire [Txns-1:0] next_in_order = service_valid ? service_next : {Txns{1'b0}};
  wire [Txns-1:0] eligible = txn_valid_reg & (head_of_id | next_in_order) & ~held_pick &
      ~held_current & (txn_error_reg | ((txn_split_reg | txn_long_reg) & txn_first_ready_reg));
  wire [Txns-1:0] pick_grant;
  wire pick_any;
  wire [TxnW-1:0] pick_txn;

  hic_prio_enc #(
      .N      (Txns),
      .W      (TxnW),
      .ONE_HOT(1)
  ) u_pick_index (
      .in   (pick_grant),
      .found(pick_any),
      .index(pick_txn)
  );

  // burst in service, or else the picked burst
  wire src_pick = !cur_active_reg && pick_valid_reg;
  wire [SlotW-1:0] service_slot = cur_active_reg ? cur_slot_reg : txn_first_slot_reg[pick_txn_reg];
  wire service_error = cur_active_reg ? cur_error_reg : txn_error_reg[pick_txn_reg];
  wire [1:0] service_error_resp = cur_active_reg ? cur_resp_reg : txn_resp_reg[pick_txn_reg];
  wire [`HIC_ID_W-1:0] service_id = cur_active_reg ? cur_id_reg : txn_id_reg[pick_txn_reg];
  wire [`HIC_LEN_W-1:0] service_left = cur_active_reg ? cur_left_reg : txn_len_reg[pick_txn_reg];
  wire service_last = (service_left == {`HIC_LEN_W{1'b0}});

  // A line that returns while nothing is stored starts its burst from the
  // return lane, which saves the read buffer round trip on an idle port.
  // While nothing is stored no live burst has sent a beat, so every burst
  // that may start holds its first slot and at most one matches. Each
  // burst's first slot is compared with both return sources, so the lane
  // select comes after the compare.
  wire [Txns-1:0] start_ready = txn_valid_reg & txn_bound_reg & head_of_id &
      (txn_split_reg | txn_long_reg) & ~txn_error_reg;
  wire [Txns-1:0] start_match_return;
  wire [Txns-1:0] start_match_forward;
  wire [Txns-1:0] txn_len_zero;

  genvar burst;
  generate
    for (burst = 0; burst < Txns; burst = burst + 1) begin : g_start
      assign start_match_return[burst] = (txn_first_slot_reg[burst] == rr_index);
      assign start_match_forward[burst] = (txn_first_slot_reg[burst] == fr_index);
      assign txn_len_zero[burst] = (txn_len_reg[burst] == {`HIC_LEN_W{1'b0}});
    end
  endgenerate

  wire [Txns-1:0] start_hit = start_ready & (rr_valid ? start_match_return :
      (fr_valid ? start_match_forward : {Txns{1'b0}}));
  wire start_found;
  wire [TxnW-1:0] start_txn;
  reg [`HIC_ID_W-1:0] start_id;
  reg [`HIC_LEN_W-1:0] start_len;

  hic_prio_enc #(
      .N      (Txns),
      .W      (TxnW),
      .ONE_HOT(1)
  ) u_start_index (
      .in   (start_hit),
      .found(start_found),
      .index(start_txn)
  );

  wire return_start = !service_valid && start_found;

  always @* begin : start_select
    integer entry;
    start_id  = {`HIC_ID_W{1'b0}};
    start_len = {`HIC_LEN_W{1'b0}};
    for (entry = 0; entry < Txns; entry = entry + 1) begin
      start_id  = start_id | ({`HIC_ID_W{start_hit[entry]}} & txn_id_reg[entry]);
      start_len = start_len | ({`HIC_LEN_W{start_hit[entry]}} & txn_len_reg[entry]);
    end
  end

  wire start_last = |(start_hit & txn_len_zero);
  wire start_split = |(start_hit & txn_split_reg);

  wire [TxnW-1:0] src_txn = service_valid ? service_txn : start_txn;
  wire [Txns-1:0] src_txn_bit = service_valid ? txn_one << service_txn : start_hit;
  wire [SlotW-1:0] src_slot = service_valid ? service_slot : ret_slot;
  wire src_error = service_valid && service_error;
  wire [`HIC_ID_W-1:0] src_id = service_valid ? service_id : start_id;
  wire [`HIC_LEN_W-1:0] src_left = service_valid ? service_left : start_len;
  wire src_last = service_valid ? service_last : start_last;

  // A burst still being split is the head of the split queue, so its newest
  // bound line is in previous_slot_reg. A beat from that slot has no next
  // slot yet, and the engine takes the slot of the next line at its issue.
  wire src_split = service_valid ? txn_split_reg[service_txn] : start_split;
  wire src_next_open = !src_split && (src_slot == previous_slot_reg);
  wire src_held = cur_active_reg && cur_wait_reg;

  // Only a stored burst reads the read buffer, because a returning line
  // never lands on a slot that already has its data. The return lane
  // reaches only the bypass into the R register.
  wire service_ready = slot_ready_reg[service_slot] && !src_held;
  wire service_return = rr_valid ? (rr_index == service_slot) :
      (fr_valid && (fr_index == service_slot));
  wire service_bypass = service_return && !slot_ready_reg[service_slot] && !src_held;

  wire room_buffer;
  wire room_direct;
  wire fire_buffer = service_valid && !service_error && service_ready && room_buffer;
  wire fire_direct = (service_valid ? (service_error || service_bypass) : return_start) &&
      room_direct;
  wire fire = fire_buffer || fire_direct;
  wire fire_slot = fire && !src_error;
  wire [`HIC_DATA_W-1:0] direct_data = src_error ? {`HIC_DATA_W{1'b0}} : ret_data;
  wire [1:0] direct_resp = src_error ? service_error_resp : ret_host_resp;

  wire pick_load = !pick_valid_reg || (fire && src_pick);

  hic_rr_arb #(
      .N(Txns)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(pick_load && pick_any),
      .grant  (pick_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else if (pick_load) begin
      pick_valid_reg <= pick_any;
    end
  end

  always @(posedge clk) begin
    if (pick_load && pick_any) begin
      pick_txn_reg <= pick_txn;
    end
  end

  // IDs of the live transactions, for the list tails
  wire [Txns*`HIC_ID_W-1:0] txn_ids;

  genvar txn;
  generate
    for (txn = 0; txn < Txns; txn = txn + 1) begin : g_txn_id
      assign txn_ids[txn*`HIC_ID_W+:`HIC_ID_W] = txn_id_reg[txn];
    end
  endgenerate

  // ID list release
  // A finished burst is released from its ID list one cycle after its last
  // beat, which keeps the list update off the downstream return of the same
  // cycle. The list shows its heads with the release applied, and the entry
  // is not reused until the release is done.
  reg order_free_reg;
  reg [TxnW-1:0] order_free_txn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_free_reg <= 1'b0;
    end else begin
      order_free_reg <= fire && src_last;
    end
  end

  always @(posedge clk) begin
    if (fire && src_last) begin
      order_free_txn_reg <= src_txn;
    end
  end

  assign order_free_bit = order_free_reg ? txn_one << order_free_txn_reg : {Txns{1'b0}};

  hic_port_idq #(
      .ENTRIES  (Txns),
      .INDEX_W  (TxnW),
      .FREE_LATE(1)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_id   (txn_ids),
      .alloc_valid(ar_accept),
      .alloc_index(new_txn),
      .alloc_id   (s_arid),
      .free_valid (order_free_reg),
      .free_index (order_free_txn_reg),
      .peek_index (service_txn),
      .peek_next  (service_next),
      .head       (head_of_id)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_active_reg <= 1'b0;
      cur_wait_reg   <= 1'b0;
    end else if (fire) begin
      cur_active_reg <= !src_last;
      cur_wait_reg   <= !src_last && !src_error && src_next_open && !issue;
    end else if (issue) begin
      cur_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      cur_txn_reg   <= src_txn;
      cur_slot_reg  <= src_next_open ? issue_slot : slot_next_reg[src_slot];
      cur_left_reg  <= src_left - 1'b1;
      cur_error_reg <= src_error;
      cur_resp_reg  <= service_error_resp;
      cur_id_reg    <= src_id;
    end else if (src_held && issue) begin
      cur_slot_reg <= issue_slot;
    end
  end

  // ----------------------------------------------------------------------------
  // Read buffer and R output
  // ----------------------------------------------------------------------------
  wire buffer_free_valid;
  wire [SlotW-1:0] buffer_free_slot;
  wire output_busy;

  hic_port_rbuf #(
      .SLOTS(Slots)
  ) u_rbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (ret_valid),
      .write_slot  (ret_slot),
      .write_data  (ret_data),
      .read_valid  (fire_buffer),
      .read_slot   (service_slot),
      .read_id     (service_id),
      .read_resp   (slot_resp_reg[service_slot]),
      .read_zero   (slot_zero_reg[service_slot]),
      .read_last   (service_last),
      .read_room   (room_buffer),
      .direct_valid(fire_direct),
      .direct_id   (src_id),
      .direct_data (direct_data),
      .direct_resp (direct_resp),
      .direct_last (src_last),
      .direct_room (room_direct),
      .free_valid  (buffer_free_valid),
      .free_slot   (buffer_free_slot),
      .s_rid       (s_rid),
      .s_rdata     (s_rdata),
      .s_rresp     (s_rresp),
      .s_rlast     (s_rlast),
      .s_rvalid    (s_rvalid),
      .s_rready    (s_rready),
      .busy        (output_busy)
  );

  // ----------------------------------------------------------------------------
  // Transaction and slot tables
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      txn_valid_reg       <= {Txns{1'b0}};
      txn_split_reg       <= {Txns{1'b0}};
      txn_bound_reg       <= {Txns{1'b0}};
      txn_first_ready_reg <= {Txns{1'b0}};
      slot_free_reg       <= {Slots{1'b1}};
      slot_ready_reg      <= {Slots{1'b0}};
      slot_first_reg      <= {Slots{1'b0}};
    end else begin
      txn_first_ready_reg <= txn_first_ready_reg | txn_first_done;
      slot_ready_reg      <= slot_ready_reg | slot_done;

      // The burst that sends its last beat is never the one accepted.
      txn_valid_reg <= (txn_valid_reg | accept_bit) & ~((fire && src_last) ? src_txn_bit :
          {Txns{1'b0}});

      if (ar_accept) begin
        txn_split_reg[new_txn]       <= dec_error;
        txn_bound_reg[new_txn]       <= 1'b0;
        txn_first_ready_reg[new_txn] <= 1'b0;
      end

      if (issue) begin
        slot_free_reg[issue_slot]  <= 1'b0;
        slot_ready_reg[issue_slot] <= 1'b0;
        slot_first_reg[issue_slot] <= (head_beat == {LineW{1'b0}});
        if (head_beat == {LineW{1'b0}}) begin
          txn_bound_reg[head_txn] <= 1'b1;
        end
        if (issue_last) begin
          txn_split_reg[head_txn] <= 1'b1;
        end
      end

      // A beat read from the buffer keeps its slot until it leaves the buffer
      // output.
      if (fire_slot) begin
        slot_ready_reg[src_slot] <= 1'b0;
        slot_first_reg[src_slot] <= 1'b0;
        if (fire_direct) begin
          slot_free_reg[src_slot] <= 1'b1;
        end
      end
      if (buffer_free_valid) begin
        slot_free_reg[buffer_free_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : table_data
    integer entry;
    for (entry = 0; entry < Slots; entry = entry + 1) begin
      if (slot_done[entry]) begin
        {slot_resp_reg[entry], slot_zero_reg[entry]} <= slot_done_data[entry*DataW+:DataW];
      end
    end
    if (ar_accept) begin
      txn_error_reg[new_txn] <= dec_error;
      txn_long_reg[new_txn]  <= ar_long && !dec_error;
      txn_id_reg[new_txn]    <= s_arid;
      txn_len_reg[new_txn]   <= s_arlen;
      txn_resp_reg[new_txn]  <= dec_resp;
    end
    if (issue) begin
      if (head_beat == {LineW{1'b0}}) begin
        txn_first_slot_reg[head_txn] <= issue_slot;
      end else begin
        slot_next_reg[previous_slot_reg] <= issue_slot;
      end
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
  // The host line of every slot is kept for the record of a failed return.
  // Its table is a register file, because it is only read by slot.
  wire [`HIC_LINE_W-1:0] failed_line;
  wire line_failed = rr_valid && rr_failed;

  hic_ram_1r1w #(
      .WIDTH     (`HIC_LINE_W),
      .DEPTH     (Slots),
      .FLOP_LIMIT(TableFlops)
  ) u_line_table (
      .clk  (clk),
      .wen  (issue),
      .waddr(issue_slot),
      .wdata({head_line[`HIC_LINE_W-1:LineW], issue_offset}),
      .ren  (line_failed),
      .raddr(rr_index),
      .rdata(failed_line)
  );

  hic_port_rec #(
      .PORT (PORT),
      .WRITE(0)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .answer_valid  (ar_error),
      .answer_code   (dec_code),
      .answer_resp   (dec_resp),
      .answer_id     (s_arid),
      .answer_addr   (s_araddr),
      .answer_len    (s_arlen),
      .answer_size   (s_arsize),
      .answer_burst  (s_arburst),
      .failed_valid  (line_failed),
      .failed_id     (txn_id_reg[lane_txns[0+:TxnW]]),
      .failed_resp   (rr_resp),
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
  assign ev_line = s_rvalid && s_rready;
  assign idle = !(|txn_valid_reg) && !lq_valid_reg && !output_busy && !err_valid && !line_err_valid;

endmodule
