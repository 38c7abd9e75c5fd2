// ============================================================================
// hic_lock_table.v : page lock entries, line states and compare
// ============================================================================

`include "hic_defs.vh"

module hic_lock_table #(
    parameter integer ENTRIES  = 32,
    parameter integer CTX_W    = 5,
    parameter integer LINES    = 64,
    parameter integer LINE_W   = 6,
    parameter integer LANES    = 4,
    parameter integer PAGE_W   = 28,
    parameter integer WTAGS    = 64,
    parameter integer WTAG_W   = 6,
    parameter integer LSTATE_W = 2,
    parameter integer DONES    = 2
) (
    input wire clk,
    input wire rst_n,

    // compare stage
    input  wire [        LANES-1:0] cq_valid,
    input  wire [ LANES*PAGE_W-1:0] cq_page,
    input  wire [ LANES*LINE_W-1:0] cq_line,
    output wire [LANES*ENTRIES-1:0] hit,

    // dispatch view of the entry each lane hit
    output wire [LANES*`HIC_MK_W-1:0] view_kind,
    output wire [          LANES-1:0] view_final,
    output wire [          LANES-1:0] view_direct,
    output wire [   LANES*PAGE_W-1:0] view_dest,
    output wire [ LANES*LSTATE_W-1:0] view_state,

    // dispatch view of the entry an operation names
    input  wire [    LANES*CTX_W-1:0] op_ctx,
    output wire [          LANES-1:0] op_busy,
    output wire [LANES*`HIC_MK_W-1:0] op_kind,
    output wire [          LANES-1:0] op_abort,
    output wire [          LANES-1:0] op_dirty,
    output wire [          LANES-1:0] op_writes,
    output wire [          LANES-1:0] op_wrote,

    // dispatch actions, at most one kind per lane and cycle
    input wire [          LANES-1:0] act_install,
    input wire [          LANES-1:0] act_release,
    input wire [          LANES-1:0] act_redirect,
    input wire [          LANES-1:0] act_dirty,
    input wire [          LANES-1:0] act_abort,
    input wire [          LANES-1:0] act_count,
    input wire [          LANES-1:0] act_cancel,
    input wire [          LANES-1:0] act_wrote,
    input wire [          LANES-1:0] act_direct,
    input wire [    LANES*CTX_W-1:0] act_ctx,
    input wire [   LANES*LINE_W-1:0] act_line,
    input wire [   LANES*PAGE_W-1:0] act_page,
    input wire [LANES*`HIC_MK_W-1:0] act_kind,
    input wire [   LANES*PAGE_W-1:0] act_dest,
    input wire [   LANES*WTAG_W-1:0] act_wtag,

    // copy claims and line writes
    input  wire              lc_valid,
    output wire              lc_ready,
    input  wire [ CTX_W-1:0] lc_ctx,
    input  wire [LINE_W-1:0] lc_line,
    input  wire              lc_redo,
    output wire              lcr_valid,
    output wire [ CTX_W-1:0] lcr_ctx,
    output wire [LINE_W-1:0] lcr_line,
    output wire              lcr_go,
    input  wire              ld_valid,
    input  wire [ CTX_W-1:0] ld_ctx,
    input  wire [LINE_W-1:0] ld_line,
    input  wire              ld_ok,

    // completions of source writes, lane l on port l[0]
    input wire [           DONES-1:0] br_valid,
    input wire [DONES*(WTAG_W-1)-1:0] br_slot,

    // status
    output wire [ENTRIES-1:0] busy
);

  localparam integer CtxW = CTX_W;
  localparam integer LineW = LINE_W;
  localparam integer KindW = `HIC_MK_W;
  localparam integer StateW = LSTATE_W;
  localparam integer WTagW = WTAG_W;
  localparam integer SlotW = WTAG_W - 1;
  localparam integer CountW = WTagW + 1;
  localparam integer RowW = LINES * StateW;

  // ----------------------------------------------------------------------------
  // Line states
  // ----------------------------------------------------------------------------
  localparam [StateW-1:0] LineIdle = 2'd0;
  localparam [StateW-1:0] LineInFlight = 2'd1;
  localparam [StateW-1:0] LineCopied = 2'd2;
  localparam [StateW-1:0] LineRedirected = 2'd3;

  // ----------------------------------------------------------------------------
  // Entry registers
  // ----------------------------------------------------------------------------
  reg  [       ENTRIES-1:0] busy_reg;
  reg  [ENTRIES*PAGE_W-1:0] page_reg;
  reg  [ ENTRIES*KindW-1:0] kind_reg;
  reg  [ENTRIES*PAGE_W-1:0] dest_reg;
  reg  [       ENTRIES-1:0] abort_reg;
  reg  [     2*ENTRIES-1:0] cancel_reg;
  reg  [ENTRIES*CountW-1:0] writes_reg;
  reg  [       ENTRIES-1:0] wrote_reg;

  // A promote started by a demand line knows its frame at the install, and
  // only such a lock sends host requests to its destination.
  reg  [       ENTRIES-1:0] direct_reg;
  reg  [  ENTRIES*RowW-1:0] line_reg;

  // A host write to the source of a copy marks its line dirty beside the
  // copy state, so a copy write that lands later cannot hide it.
  reg  [ ENTRIES*LINES-1:0] dirty_reg;

  // source write tags in flight, with the line each one writes
  reg  [         WTAGS-1:0] src_valid_reg;
  reg  [    WTAGS*CtxW-1:0] src_ctx_reg;
  reg  [   WTAGS*LineW-1:0] src_line_reg;

  wire [       ENTRIES-1:0] installed;
  wire [       ENTRIES-1:0] final_pass;
  wire [       ENTRIES-1:0] dirty_any;

  genvar entry;
  genvar lane;
  genvar tag;

  // ----------------------------------------------------------------------------
  // Install and release masks
  // ----------------------------------------------------------------------------
  reg [ENTRIES-1:0] install_mask;
  reg [ENTRIES-1:0] release_mask;
  reg [ENTRIES-1:0] abort_mask;
  reg [ENTRIES-1:0] cancel_mask;
  reg [ENTRIES-1:0] wrote_mask;

  // A release is made only by an operation, on the entry it names, so its
  // mask is decoded from op_ctx and does not wait for the promote start.
  always @(*) begin : b_masks
    integer index;
    install_mask = {ENTRIES{1'b0}};
    release_mask = {ENTRIES{1'b0}};
    abort_mask   = {ENTRIES{1'b0}};
    cancel_mask  = {ENTRIES{1'b0}};
    wrote_mask   = {ENTRIES{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      install_mask = install_mask |
          ({{(ENTRIES - 1) {1'b0}}, act_install[index]} << act_ctx[index*CtxW+:CtxW]);
      release_mask = release_mask |
          ({{(ENTRIES - 1) {1'b0}}, act_release[index]} << op_ctx[index*CtxW+:CtxW]);
      abort_mask = abort_mask |
          ({{(ENTRIES - 1) {1'b0}}, act_abort[index]} << act_ctx[index*CtxW+:CtxW]);
      cancel_mask = cancel_mask |
          ({{(ENTRIES - 1) {1'b0}}, act_cancel[index]} << act_ctx[index*CtxW+:CtxW]);
      wrote_mask = wrote_mask |
          ({{(ENTRIES - 1) {1'b0}}, act_wrote[index]} << act_ctx[index*CtxW+:CtxW]);
    end
  end

  assign installed = install_mask;
  assign busy      = busy_reg;

  // ----------------------------------------------------------------------------
  // Compare stage
  // ----------------------------------------------------------------------------
  // The operation one stage behind the dispatch stage compares against the
  // registered table, so installs and releases made by the dispatch stage in
  // this cycle are folded into its result here.
  reg  [LANES*ENTRIES-1:0] hit_reg;
  wire [LANES*ENTRIES-1:0] hit_next;

  // Every page belongs to one bank lane, so an entry is hit by one lane at
  // most, and each entry keeps the line of the request that hit it.
  reg  [ENTRIES*LineW-1:0] entry_line_reg;
  reg  [ENTRIES*LineW-1:0] entry_line_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_compare
      wire [PAGE_W-1:0] page = cq_page[lane*PAGE_W+:PAGE_W];
      wire [ENTRIES-1:0] match;
      wire install_here = act_install[lane] && (act_page[lane*PAGE_W+:PAGE_W] == page);
      wire [ENTRIES-1:0] install_hit =
          {{(ENTRIES - 1) {1'b0}}, install_here} << act_ctx[lane*CtxW+:CtxW];

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        assign match[entry] = busy_reg[entry] && (page_reg[entry*PAGE_W+:PAGE_W] == page);
      end

      assign hit_next[lane*ENTRIES+:ENTRIES] = cq_valid[lane] ?
          ((match & ~release_mask) | install_hit) : {ENTRIES{1'b0}};
    end
  endgenerate

  always @(*) begin : b_entry_line
    integer index;
    integer lane_index;
    entry_line_next = {(ENTRIES * LineW) {1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        entry_line_next[index*LineW+:LineW] = entry_line_next[index*LineW+:LineW] |
            (cq_line[lane_index*LineW+:LineW] & {LineW{hit_next[lane_index*ENTRIES+index]}});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg        <= {(LANES * ENTRIES) {1'b0}};
      entry_line_reg <= {(ENTRIES * LineW) {1'b0}};
    end else begin
      hit_reg        <= hit_next;
      entry_line_reg <= entry_line_next;
    end
  end

  assign hit = hit_reg;

  // ----------------------------------------------------------------------------
  // Per-entry summaries
  // ----------------------------------------------------------------------------
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_summary
      assign dirty_any[entry]  = |dirty_reg[entry*LINES+:LINES];
      assign final_pass[entry] = cancel_reg[entry*2+1];
    end
  endgenerate

  // two state bits of every line named by a one-hot
  function automatic [RowW-1:0] field_mask;
    input [LINES-1:0] onehot;
    integer line;
    begin
      for (line = 0; line < LINES; line = line + 1) begin
        field_mask[line*StateW+:StateW] = {StateW{onehot[line]}};
      end
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Dispatch views
  // ----------------------------------------------------------------------------
  // Each entry picks the state of its own line from registers, and a lane
  // then takes the state of the entry it hit.
  wire [ENTRIES*StateW-1:0] entry_state;
  wire [ ENTRIES*LINES-1:0] entry_onehot;
  wire [  ENTRIES*RowW-1:0] entry_field;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry_state
      wire [ RowW-1:0] row = line_reg[entry*RowW+:RowW];
      wire [LineW-1:0] line = entry_line_reg[entry*LineW+:LineW];
      wire [LINES-1:0] onehot = {{(LINES - 1) {1'b0}}, 1'b1} << line;

      assign entry_state[entry*StateW+:StateW] = row[line*StateW+:StateW];
      assign entry_onehot[entry*LINES+:LINES]  = onehot;
      assign entry_field[entry*RowW+:RowW]     = field_mask(onehot);
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_view
      wire [ENTRIES-1:0] lane_hit = hit_reg[lane*ENTRIES+:ENTRIES];
      wire [   CtxW-1:0] ctx = op_ctx[lane*CtxW+:CtxW];
      reg  [  KindW-1:0] kind_sel;
      reg                final_sel;
      reg                direct_sel;
      reg  [ PAGE_W-1:0] dest_sel;
      reg  [ StateW-1:0] state_sel;

      // one-hot select of the entry found by the compare
      always @(*) begin : b_view
        integer index;
        kind_sel   = {KindW{1'b0}};
        final_sel  = 1'b0;
        direct_sel = 1'b0;
        dest_sel   = {PAGE_W{1'b0}};
        state_sel  = {StateW{1'b0}};
        for (index = 0; index < ENTRIES; index = index + 1) begin
          kind_sel   = kind_sel | (kind_reg[index*KindW+:KindW] & {KindW{lane_hit[index]}});
          final_sel  = final_sel | (final_pass[index] & lane_hit[index]);
          direct_sel = direct_sel | (direct_reg[index] & lane_hit[index]);
          dest_sel   = dest_sel | (dest_reg[index*PAGE_W+:PAGE_W] & {PAGE_W{lane_hit[index]}});
          state_sel  = state_sel | (entry_state[index*StateW+:StateW] & {StateW{lane_hit[index]}});
        end
      end

      assign view_kind[lane*KindW+:KindW]    = kind_sel;
      assign view_final[lane]                = final_sel;
      assign view_direct[lane]               = direct_sel;
      assign view_dest[lane*PAGE_W+:PAGE_W]  = dest_sel;
      assign view_state[lane*StateW+:StateW] = state_sel;

      assign op_busy[lane]                   = busy_reg[ctx];
      assign op_kind[lane*KindW+:KindW]      = kind_reg[ctx*KindW+:KindW];
      assign op_abort[lane]                  = abort_reg[ctx];
      assign op_dirty[lane]                  = dirty_any[ctx];
      assign op_writes[lane]                 = (writes_reg[ctx*CountW+:CountW] != {CountW{1'b0}});
      assign op_wrote[lane]                  = wrote_reg[ctx];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Copy claims
  // ----------------------------------------------------------------------------
  wire [StateW-1:0] claim_state = line_reg[lc_ctx*RowW+lc_line*StateW+:StateW];
  wire [LINES-1:0] claim_dirty_row = dirty_reg[lc_ctx*LINES+:LINES];
  wire claim_dirty = claim_dirty_row[lc_line];
  wire claim_quiet = (writes_reg[lc_ctx*CountW+:CountW] == {CountW{1'b0}});
  reg claim_touched;
  reg [WTAGS-1:0] claim_line_hit;

  // source writes of the claimed line still in flight
  always @(*) begin : b_line_hit
    integer index;
    for (index = 0; index < WTAGS; index = index + 1) begin
      claim_line_hit[index] = src_valid_reg[index] &&
          (src_ctx_reg[index*CtxW+:CtxW] == lc_ctx) &&
          (src_line_reg[index*LineW+:LineW] == lc_line);
    end
  end

  wire claim_line_quiet = !(|claim_line_hit);

  // A host action on the claimed line in the same cycle goes first, so the
  // claim then skips the line and the host state stands.
  always @(*) begin : b_touch
    integer index;
    claim_touched = 1'b0;
    for (index = 0; index < LANES; index = index + 1) begin
      if ((act_redirect[index] || act_dirty[index]) && act_ctx[index*CtxW+:CtxW] == lc_ctx &&
          act_line[index*LineW+:LineW] == lc_line) begin
        claim_touched = 1'b1;
      end
    end
  end

  // The final pass waits for the source writes of the page to drain, which
  // is bounded because writes to the page are held by then.
  assign lc_ready = !(lc_redo && final_pass[lc_ctx] && !claim_quiet);

  // A first pass copies every line not yet copied, and a re-copy pass every
  // dirty line, once no source write of that line is in flight. A claim that
  // goes clears the dirty bit. The check is per line, because a page written
  // without a pause never drains its whole count before the final pass.
  wire claim_fire = lc_valid && lc_ready;
  wire claim_go = claim_fire && busy_reg[lc_ctx] && !claim_touched && claim_line_quiet &&
      (lc_redo ? claim_dirty : (claim_state == LineIdle));
  wire claim_clean = claim_go;

  reg lcr_valid_reg;
  reg [CtxW-1:0] lcr_ctx_reg;
  reg [LineW-1:0] lcr_line_reg;
  reg lcr_go_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lcr_valid_reg <= 1'b0;
      lcr_ctx_reg   <= {CtxW{1'b0}};
      lcr_line_reg  <= {LineW{1'b0}};
      lcr_go_reg    <= 1'b0;
    end else begin
      lcr_valid_reg <= claim_fire;
      if (claim_fire) begin
        lcr_ctx_reg  <= lc_ctx;
        lcr_line_reg <= lc_line;
        lcr_go_reg   <= claim_go;
      end
    end
  end

  assign lcr_valid = lcr_valid_reg;
  assign lcr_ctx   = lcr_ctx_reg;
  assign lcr_line  = lcr_line_reg;
  assign lcr_go    = lcr_go_reg;

  // ----------------------------------------------------------------------------
  // Line state update
  // ----------------------------------------------------------------------------
  // Each source names at most one line. Its line is decoded once to a mask,
  // and every row applies the masks of the sources that name it. The writes
  // are made in rising priority (copy write, claim, host action, install), so
  // the later one wins on a line named twice in a cycle.
  wire [LINES-1:0] line_one = {{(LINES - 1) {1'b0}}, 1'b1};
  wire [LINES-1:0] copy_onehot = line_one << ld_line;
  wire [LINES-1:0] claim_onehot = line_one << lc_line;
  wire [RowW-1:0] copy_field = field_mask(copy_onehot);
  wire [RowW-1:0] claim_field = field_mask(claim_onehot);

  wire [ENTRIES-1:0] written;
  wire [ENTRIES*RowW-1:0] line_next;
  wire [ENTRIES*LINES-1:0] dirty_next;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_written
      wire [RowW-1:0] row = line_reg[entry*RowW+:RowW];
      assign written[entry] = ld_valid && ld_ok && ld_ctx == entry &&
          row[ld_line*StateW+:StateW] == LineInFlight;
    end

    // A redirect or a dirty mark comes from the host request that hit the
    // entry, so its line is the entry's own line.
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_row
      reg [ RowW-1:0] row_next;
      reg [LINES-1:0] row_dirty_next;
      reg             redirect_here;
      reg             dirty_here;

      always @(*) begin : b_row
        integer index;
        redirect_here = 1'b0;
        dirty_here    = 1'b0;
        for (index = 0; index < LANES; index = index + 1) begin
          if (act_ctx[index*CtxW+:CtxW] == entry) begin
            redirect_here = redirect_here | act_redirect[index];
            dirty_here    = dirty_here | act_dirty[index];
          end
        end
        row_next       = line_reg[entry*RowW+:RowW];
        row_dirty_next = dirty_reg[entry*LINES+:LINES];
        if (written[entry]) begin
          row_next = (row_next & ~copy_field) | (copy_field & {LINES{LineCopied}});
        end
        if (claim_go && lc_ctx == entry) begin
          row_next = (row_next & ~claim_field) | (claim_field & {LINES{LineInFlight}});
        end
        if (claim_clean && lc_ctx == entry) begin
          row_dirty_next = row_dirty_next & ~claim_onehot;
        end
        if (redirect_here) begin
          row_next = (row_next & ~entry_field[entry*RowW+:RowW]) |
              (entry_field[entry*RowW+:RowW] & {LINES{LineRedirected}});
        end
        if (dirty_here) begin
          row_dirty_next = row_dirty_next | entry_onehot[entry*LINES+:LINES];
        end
        if (installed[entry]) begin
          row_next       = {LINES{LineIdle}};
          row_dirty_next = {LINES{1'b0}};
        end
      end

      assign line_next[entry*RowW+:RowW]    = row_next;
      assign dirty_next[entry*LINES+:LINES] = row_dirty_next;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      line_reg  <= {ENTRIES * LINES{LineIdle}};
      dirty_reg <= {ENTRIES * LINES{1'b0}};
    end else begin
      line_reg  <= line_next;
      dirty_reg <= dirty_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Source writes in flight
  // ----------------------------------------------------------------------------
  reg [WTAGS-1:0] src_done;

  always @(*) begin : b_done
    integer index;
    src_done = {WTAGS{1'b0}};
    for (index = 0; index < DONES; index = index + 1) begin
      if (br_valid[index]) begin
        src_done = src_done | ({{(WTAGS - 1) {1'b0}}, 1'b1} <<
            {index[0], br_slot[index*SlotW+:SlotW]});
      end
    end
  end

  generate
    for (tag = 0; tag < WTAGS; tag = tag + 1) begin : g_src
      reg              set_here;
      reg  [ CtxW-1:0] set_ctx;
      reg  [LineW-1:0] set_line;
      wire [ CtxW-1:0] ctx = src_ctx_reg[tag*CtxW+:CtxW];

      always @(*) begin : b_set
        integer index;
        set_here = 1'b0;
        set_ctx  = ctx;
        set_line = src_line_reg[tag*LineW+:LineW];
        for (index = 0; index < LANES; index = index + 1) begin
          if (act_count[index] && act_wtag[index*WTagW+:WTagW] == tag) begin
            set_here = 1'b1;
            set_ctx  = act_ctx[index*CtxW+:CtxW];
            set_line = act_line[index*LineW+:LineW];
          end
        end
      end

      // A release forgets the writes still counted against its entry, so a
      // late response never reaches the entry's next owner.
      always @(posedge clk) begin
        if (!rst_n) begin
          src_valid_reg[tag] <= 1'b0;
          src_ctx_reg[tag*CtxW+:CtxW] <= {CtxW{1'b0}};
          src_line_reg[tag*LineW+:LineW] <= {LineW{1'b0}};
        end else if (set_here) begin
          src_valid_reg[tag] <= 1'b1;
          src_ctx_reg[tag*CtxW+:CtxW] <= set_ctx;
          src_line_reg[tag*LineW+:LineW] <= set_line;
        end else if (src_done[tag] || release_mask[ctx]) begin
          src_valid_reg[tag] <= 1'b0;
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Source writes finishing this cycle
  // ----------------------------------------------------------------------------
  // At most DONES write responses finish a cycle, so each entry's count is
  // decremented from these lookups rather than from every tag.
  wire [     DONES-1:0] done_hit;
  wire [DONES*CtxW-1:0] done_ctx;

  generate
    for (tag = 0; tag < DONES; tag = tag + 1) begin : g_done
      wire [SlotW:0] done_tag = {tag[0], br_slot[tag*SlotW+:SlotW]};

      assign done_hit[tag] = br_valid[tag] && src_valid_reg[done_tag];
      assign done_ctx[tag*CtxW+:CtxW] = src_ctx_reg[done_tag*CtxW+:CtxW];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Entry fields
  // ----------------------------------------------------------------------------
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_fields
      reg [CountW-1:0] increments;
      reg [CountW-1:0] decrements;
      reg [PAGE_W-1:0] new_page;
      reg [KindW-1:0] new_kind;
      reg [PAGE_W-1:0] new_dest;
      reg new_direct;
      wire [1:0] cancels = cancel_reg[entry*2+:2];

      always @(*) begin : b_fields
        integer index;
        increments = {CountW{1'b0}};
        decrements = {CountW{1'b0}};
        new_page   = page_reg[entry*PAGE_W+:PAGE_W];
        new_kind   = kind_reg[entry*KindW+:KindW];
        new_dest   = dest_reg[entry*PAGE_W+:PAGE_W];
        new_direct = direct_reg[entry];
        for (index = 0; index < LANES; index = index + 1) begin
          if (act_count[index] && act_ctx[index*CtxW+:CtxW] == entry) begin
            increments = increments + 1'b1;
          end
          if (act_install[index] && act_ctx[index*CtxW+:CtxW] == entry) begin
            new_page   = act_page[index*PAGE_W+:PAGE_W];
            new_kind   = act_kind[index*KindW+:KindW];
            new_dest   = act_dest[index*PAGE_W+:PAGE_W];
            new_direct = act_direct[index];
          end
        end
        for (index = 0; index < DONES; index = index + 1) begin
          if (done_hit[index] && done_ctx[index*CtxW+:CtxW] == entry) begin
            decrements = decrements + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg[entry]                  <= 1'b0;
          page_reg[entry*PAGE_W+:PAGE_W]   <= {PAGE_W{1'b0}};
          kind_reg[entry*KindW+:KindW]     <= {KindW{1'b0}};
          dest_reg[entry*PAGE_W+:PAGE_W]   <= {PAGE_W{1'b0}};
          direct_reg[entry]                <= 1'b0;
          abort_reg[entry]                 <= 1'b0;
          cancel_reg[entry*2+:2]           <= 2'd0;
          writes_reg[entry*CountW+:CountW] <= {CountW{1'b0}};
          wrote_reg[entry]                 <= 1'b0;
        end else if (installed[entry]) begin
          busy_reg[entry]                  <= 1'b1;
          page_reg[entry*PAGE_W+:PAGE_W]   <= new_page;
          kind_reg[entry*KindW+:KindW]     <= new_kind;
          dest_reg[entry*PAGE_W+:PAGE_W]   <= new_dest;
          direct_reg[entry]                <= new_direct;
          abort_reg[entry]                 <= 1'b0;
          cancel_reg[entry*2+:2]           <= 2'd0;
          writes_reg[entry*CountW+:CountW] <= {CountW{1'b0}};
          wrote_reg[entry]                 <= 1'b0;
        end else if (release_mask[entry]) begin
          busy_reg[entry]                  <= 1'b0;
          writes_reg[entry*CountW+:CountW] <= {CountW{1'b0}};
        end else begin
          if (abort_mask[entry]) begin
            abort_reg[entry] <= 1'b1;
          end
          if (wrote_mask[entry]) begin
            wrote_reg[entry] <= 1'b1;
          end
          if (cancel_mask[entry] && cancels != 2'd3) begin
            cancel_reg[entry*2+:2] <= cancels + 1'b1;
          end
          writes_reg[entry*CountW+:CountW] <=
              writes_reg[entry*CountW+:CountW] + increments - decrements;
        end
      end
    end
  endgenerate

endmodule
