// ============================================================================
// hic_lock_fv.sv : lock table and hold proofs at small size
// ============================================================================

`include "hic_defs.vh"

// ----------------------------------------------------------------------------
// Exclusive ownership: one lock per page, exact forwarded compare
// ----------------------------------------------------------------------------
// Two bank lanes, four entries and four pages (bit 0 of a page is its bank).
// The environment drives the compare stage and chooses installs and releases
// in the dispatch stage as the dispatch logic may: an install only when the
// registered compare found no lock and into a free entry, a release or a
// counted write only of the entry the compare found.
module hic_lock_table_fv (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] cq_valid,
    input wire [3:0] cq_page,
    input wire [1:0] want_install,
    input wire [1:0] want_release,
    input wire [3:0] pick_ctx,
    input wire [1:0] want_count,
    input wire [3:0] count_wtag,
    input wire [1:0] br_valid,
    input wire [1:0] br_slot
);

  localparam integer Entries = 4;
  localparam integer CtxW = 2;
  localparam integer Lanes = 2;
  localparam integer PageW = 2;

  // environment reset for the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // every page of a lane belongs to its bank
  always @(*) begin
    assume (cq_page[0] == 1'b0);
    assume (cq_page[2] == 1'b1);
  end

  // dispatch stage of each lane
  reg [Lanes-1:0] dp_valid_reg;
  reg [Lanes*PageW-1:0] dp_page_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_valid_reg <= 2'b00;
      dp_page_reg  <= 4'd0;
    end else begin
      dp_valid_reg <= cq_valid;
      dp_page_reg  <= cq_page;
    end
  end

  wire [Lanes*Entries-1:0] hit;
  wire [      Entries-1:0] busy;

  wire [        Lanes-1:0] act_install;
  wire [        Lanes-1:0] act_release;
  wire [        Lanes-1:0] act_count;

  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
      wire [CtxW-1:0] ctx = pick_ctx[lane*CtxW+:CtxW];
      wire found = |hit[lane*Entries+:Entries];
      assign act_install[lane] = dp_valid_reg[lane] && want_install[lane] && !found && !busy[ctx];
      assign act_release[lane] = dp_valid_reg[lane] && want_release[lane] && !want_install[lane] &&
          hit[lane*Entries+ctx];
      assign act_count[lane] = dp_valid_reg[lane] && want_count[lane] && found &&
          !want_install[lane] && !want_release[lane];
    end
  endgenerate

  // two lanes never install the same entry in one cycle
  always @(*) begin
    if (act_install[0] && act_install[1]) assume (pick_ctx[1:0] != pick_ctx[3:2]);
  end

  hic_lock_table #(
      .ENTRIES (Entries),
      .CTX_W   (CtxW),
      .LINES   (4),
      .LINE_W  (2),
      .LANES   (Lanes),
      .PAGE_W  (PageW),
      .WTAGS   (4),
      .WTAG_W  (2),
      .LSTATE_W(2)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .cq_valid    (cq_valid),
      .cq_page     (cq_page),
      .cq_line     (4'd0),
      .hit         (hit),
      .view_kind   (),
      .view_final  (),
      .view_dest   (),
      .view_state  (),
      .view_direct (),
      .op_ctx      (pick_ctx),
      .op_busy     (),
      .op_kind     (),
      .op_abort    (),
      .op_dirty    (),
      .op_writes   (),
      .op_wrote    (),
      .act_install (act_install),
      .act_release (act_release),
      .act_redirect(2'b00),
      .act_dirty   (2'b00),
      .act_abort   (2'b00),
      .act_count   (act_count),
      .act_cancel  (2'b00),
      .act_wrote   (2'b00),
      .act_direct  (2'b00),
      .act_ctx     (pick_ctx),
      .act_line    (4'd0),
      .act_page    (dp_page_reg),
      .act_kind    (8'd0),
      .act_dest    (4'd0),
      .act_wtag    (count_wtag),
      .lc_valid    (1'b0),
      .lc_ready    (),
      .lc_ctx      (2'd0),
      .lc_line     (2'd0),
      .lc_redo     (1'b0),
      .lcr_valid   (),
      .lcr_ctx     (),
      .lcr_line    (),
      .lcr_go      (),
      .ld_valid    (1'b0),
      .ld_ctx      (2'd0),
      .ld_line     (2'd0),
      .ld_ok       (1'b0),
      .br_valid    (br_valid),
      .br_slot     (br_slot),
      .busy        (busy)
  );

  // a counted source write tag is not counted twice before its response
  reg [3:0] wtag_out;
  always @(posedge clk) begin
    if (!rst_n) begin
      wtag_out <= 4'd0;
    end else begin
      wtag_out <= (wtag_out | ({3'd0, act_count[0]} << count_wtag[1:0]) |
                   ({3'd0, act_count[1]} << count_wtag[3:2])) &
          ~({3'd0, br_valid[0]} << {1'b0, br_slot[0]}) &
          ~({3'd0, br_valid[1]} << {1'b1, br_slot[1]});
    end
  end
  always @(*) begin
    if (act_count[0]) assume (hit[pick_ctx[1:0]]);
    if (act_count[1]) assume (hit[Entries+pick_ctx[3:2]]);
    if (br_valid[0]) assume (wtag_out[{1'b0, br_slot[0]}]);
    if (br_valid[1]) assume (wtag_out[{1'b1, br_slot[1]}]);
    if (act_count[0]) assume (!wtag_out[count_wtag[1:0]]);
    if (act_count[1]) assume (!wtag_out[count_wtag[3:2]]);
    if (act_count[0] && act_count[1]) assume (count_wtag[1:0] != count_wtag[3:2]);
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  integer first;
  integer second;
  integer entry;

  always @(posedge clk) begin
    if (rst_n && started) begin
      // one lock per page
      for (first = 0; first < Entries; first = first + 1) begin
        for (second = first + 1; second < Entries; second = second + 1) begin
          assert (!(busy[first] && busy[second] &&
                    u_table.page_reg[first*PageW+:PageW] == u_table.page_reg[second*PageW+:PageW]));
        end
      end
      // the forwarded compare is exact in the dispatch stage
      for (entry = 0; entry < Entries; entry = entry + 1) begin
        if (dp_valid_reg[0]) begin
          assert (hit[entry] == (busy[entry] && u_table.page_reg[entry*PageW+:PageW] ==
                                 dp_page_reg[1:0]));
        end
        if (dp_valid_reg[1]) begin
          assert (hit[Entries+entry] == (busy[entry] && u_table.page_reg[entry*PageW+:PageW] ==
                                         dp_page_reg[3:2]));
        end
        // an entry counts exactly the source write tags that name it
        assert (u_table.writes_reg[entry*3+:3] ==
                ((u_table.src_valid_reg[0] && u_table.src_ctx_reg[1:0] == entry) +
                 (u_table.src_valid_reg[1] && u_table.src_ctx_reg[3:2] == entry) +
                 (u_table.src_valid_reg[2] && u_table.src_ctx_reg[5:4] == entry) +
                 (u_table.src_valid_reg[3] && u_table.src_ctx_reg[7:6] == entry)));
      end
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Dirty lines: no host write hidden from a copy commit
// ----------------------------------------------------------------------------
// Two bank lanes, two entries of two lines and four write tags. Host writes
// to the source of a locked page mark their line dirty and count as in
// flight until their response. The copier claims and writes lines at any
// time. A shadow line is fresh once a claim went after the last write to it
// had completed. While an entry shows no dirty line and no write in flight,
// as a copy commit requires, every line the host wrote must be fresh.
module hic_lock_dirty_fv (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] cq_valid,
    input wire [3:0] cq_page,
    input wire [1:0] cq_line,
    input wire [1:0] want_install,
    input wire [1:0] want_release,
    input wire [1:0] pick_ctx,
    input wire [1:0] want_write,
    input wire [3:0] write_wtag,
    input wire [1:0] br_valid,
    input wire [1:0] br_slot,
    input wire       lc_valid,
    input wire       lc_ctx,
    input wire       lc_line,
    input wire       lc_redo,
    input wire       ld_valid,
    input wire       ld_ctx,
    input wire       ld_line,
    input wire       ld_ok
);

  localparam integer Entries = 2;
  localparam integer Lines = 2;
  localparam integer Lanes = 2;
  localparam integer PageW = 2;
  localparam integer Tags = 4;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  always @(*) begin
    assume (cq_page[0] == 1'b0);
    assume (cq_page[2] == 1'b1);
  end

  // A host write writes the line it carried through the compare stage.
  reg [Lanes-1:0] dp_valid_reg;
  reg [Lanes*PageW-1:0] dp_page_reg;
  reg [Lanes-1:0] write_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_valid_reg <= 2'b00;
      dp_page_reg  <= 4'd0;
      write_line   <= 2'b00;
    end else begin
      dp_valid_reg <= cq_valid;
      dp_page_reg  <= cq_page;
      write_line   <= cq_line;
    end
  end

  wire [Lanes*Entries-1:0] hit;
  wire [      Entries-1:0] busy;
  wire [        Lanes-1:0] op_dirty;
  wire [        Lanes-1:0] op_writes;
  wire                     lc_ready;

  wire [        Lanes-1:0] act_install;
  wire [        Lanes-1:0] act_release;
  wire [        Lanes-1:0] act_write;

  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
      wire ctx = pick_ctx[lane];
      wire found = |hit[lane*Entries+:Entries];
      assign act_install[lane] = dp_valid_reg[lane] && want_install[lane] && !found && !busy[ctx];
      assign act_release[lane] = dp_valid_reg[lane] && want_release[lane] && !want_install[lane] &&
          hit[lane*Entries+ctx];
      assign act_write[lane] = dp_valid_reg[lane] && want_write[lane] && hit[lane*Entries+ctx] &&
          !want_install[lane] && !want_release[lane];
    end
  endgenerate

  always @(*) begin
    if (act_install[0] && act_install[1]) assume (pick_ctx[0] != pick_ctx[1]);
  end

  // entries released this cycle, each on the entry its operation names
  wire [Entries-1:0] released = ({1'b0, act_release[0]} << pick_ctx[0]) |
      ({1'b0, act_release[1]} << pick_ctx[1]);

  hic_lock_table #(
      .ENTRIES (Entries),
      .CTX_W   (1),
      .LINES   (Lines),
      .LINE_W  (1),
      .LANES   (Lanes),
      .PAGE_W  (PageW),
      .WTAGS   (Tags),
      .WTAG_W  (2),
      .LSTATE_W(2)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .cq_valid    (cq_valid),
      .cq_page     (cq_page),
      .cq_line     (cq_line),
      .hit         (hit),
      .view_kind   (),
      .view_final  (),
      .view_dest   (),
      .view_state  (),
      .view_direct (),
      .op_ctx      (pick_ctx),
      .op_busy     (),
      .op_kind     (),
      .op_abort    (),
      .op_dirty    (op_dirty),
      .op_writes   (op_writes),
      .act_install (act_install),
      .act_release (act_release),
      .act_redirect(2'b00),
      .act_dirty   (act_write),
      .act_abort   (2'b00),
      .act_count   (act_write),
      .act_cancel  (2'b00),
      .act_wrote   (2'b00),
      .act_direct  (2'b00),
      .act_ctx     (pick_ctx),
      .act_line    (write_line),
      .act_page    (dp_page_reg),
      .act_kind    (8'd0),
      .act_dest    (4'd0),
      .act_wtag    (write_wtag),
      .lc_valid    (lc_valid),
      .lc_ready    (lc_ready),
      .lc_ctx      (lc_ctx),
      .lc_line     (lc_line),
      .lc_redo     (lc_redo),
      .lcr_valid   (),
      .lcr_ctx     (),
      .lcr_line    (),
      .lcr_go      (),
      .ld_valid    (ld_valid),
      .ld_ctx      (ld_ctx),
      .ld_line     (ld_line),
      .ld_ok       (ld_ok),
      .br_valid    (br_valid),
      .br_slot     (br_slot),
      .busy        (busy)
  );

  // source write tags: counted once, answered once, and forgotten with the
  // lock that counted them
  reg [Tags-1:0] wtag_out;
  reg [Tags-1:0] wtag_ctx;
  reg [Tags-1:0] wtag_line;
  wire [Tags-1:0] wtag_set = ({3'd0, act_write[0]} << write_wtag[1:0]) |
      ({3'd0, act_write[1]} << write_wtag[3:2]);
  wire [Tags-1:0] wtag_done = ({3'd0, br_valid[0]} << {1'b0, br_slot[0]}) |
      ({3'd0, br_valid[1]} << {1'b1, br_slot[1]});

  always @(posedge clk) begin
    if (!rst_n) begin
      wtag_out  <= 4'd0;
      wtag_ctx  <= 4'd0;
      wtag_line <= 4'd0;
    end else begin
      wtag_out <= (wtag_out & ~wtag_done & ~({Tags{released[0]}} & ~wtag_ctx) &
                   ~({Tags{released[1]}} & wtag_ctx)) | wtag_set;
      if (act_write[0]) wtag_ctx[write_wtag[1:0]] <= pick_ctx[0];
      if (act_write[1]) wtag_ctx[write_wtag[3:2]] <= pick_ctx[1];
      if (act_write[0]) wtag_line[write_wtag[1:0]] <= write_line[0];
      if (act_write[1]) wtag_line[write_wtag[3:2]] <= write_line[1];
    end
  end

  always @(*) begin
    if (br_valid[0]) assume (wtag_out[{1'b0, br_slot[0]}]);
    if (br_valid[1]) assume (wtag_out[{1'b1, br_slot[1]}]);
    if (act_write[0]) assume (!wtag_out[write_wtag[1:0]] && !wtag_done[write_wtag[1:0]]);
    if (act_write[1]) assume (!wtag_out[write_wtag[3:2]] && !wtag_done[write_wtag[3:2]]);
    if (act_write[0] && act_write[1]) assume (write_wtag[1:0] != write_wtag[3:2]);
  end

  // ----------------------------------------------------------------------------
  // Shadow of each line
  // ----------------------------------------------------------------------------
  reg [Entries*Lines-1:0] written_reg;
  reg [Entries*Lines-1:0] fresh_reg;
  wire [Entries-1:0] quiet = {~|(wtag_out & wtag_ctx), ~|(wtag_out & ~wtag_ctx)};
  wire claim_line_quiet = ~|(wtag_out & (lc_ctx ? wtag_ctx : ~wtag_ctx) &
                             (lc_line ? wtag_line : ~wtag_line));
  wire claim_go = u_table.claim_go;

  integer entry;
  integer line;
  integer index;
  reg write_here;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 4'd0;
      fresh_reg   <= 4'd0;
    end else begin
      for (entry = 0; entry < Entries; entry = entry + 1) begin
        for (line = 0; line < Lines; line = line + 1) begin
          write_here = 1'b0;
          for (index = 0; index < Lanes; index = index + 1) begin
            if (act_write[index] && pick_ctx[index] == entry && write_line[index] == line) begin
              write_here = 1'b1;
            end
          end
          if (act_install[0] && pick_ctx[0] == entry || act_install[1] && pick_ctx[1] == entry) begin
            written_reg[entry*Lines+line] <= 1'b0;
            fresh_reg[entry*Lines+line]   <= 1'b0;
          end else if (write_here) begin
            written_reg[entry*Lines+line] <= 1'b1;
            fresh_reg[entry*Lines+line]   <= 1'b0;
          end else if (claim_go && lc_ctx == entry && lc_line == line && claim_line_quiet) begin
            fresh_reg[entry*Lines+line] <= 1'b1;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && started) begin
      for (entry = 0; entry < Entries; entry = entry + 1) begin
        // a written line is copied again before the entry looks clean
        if (busy[entry] && u_table.dirty_reg[entry*Lines+:Lines] == 2'b00 && quiet[entry]) begin
          assert ((written_reg[entry*Lines+:Lines] & ~fresh_reg[entry*Lines+:Lines]) == 2'b00);
        end
        // the in-flight count follows the tags
        if (busy[entry]) begin
          assert ((u_table.writes_reg[entry*3+:3] != 3'd0) == !quiet[entry]);
        end
      end
      // the commit view of each lane is the view of its entry
      for (index = 0; index < Lanes; index = index + 1) begin
        assert (op_dirty[index] == |u_table.dirty_reg[pick_ctx[index]*Lines+:Lines]);
        if (busy[pick_ctx[index]]) assert (op_writes[index] == !quiet[pick_ctx[index]]);
      end
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Held requests: nothing lost, nothing duplicated
// ----------------------------------------------------------------------------
// Two lanes and eight tags. A tag is parked only while it is outside the
// hold block, and leaves it only through its replay. Every tag parked must
// be found exactly once, either held or in a replay register.
module hic_lock_hold_fv (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] hold_valid,
    input wire [5:0] hold_index,
    input wire [3:0] hold_wait,
    input wire [3:0] hold_ctx,
    input wire [3:0] hold_line,
    input wire [1:0] disp_valid,
    input wire [5:0] disp_index,
    input wire [1:0] disp_keep,
    input wire [1:0] ev_release,
    input wire [1:0] ev_fail,
    input wire [3:0] ev_ctx,
    input wire       ld_valid,
    input wire       ld_ok,
    input wire [1:0] ld_ctx,
    input wire [1:0] ld_line,
    input wire       fd_valid,
    input wire       alloc_retry,
    input wire [1:0] admit,
    input wire [1:0] lr_ready
);

  localparam integer Tags = 8;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  wire [              1:0] lr_valid;
  wire [2*`HIC_LINE_W-1:0] lr_line;
  wire [ 2*`HIC_TAG_W-1:0] lr_tag;
  wire [              1:0] lr_full;

  reg  [         Tags-1:0] inside_reg;

  // environment: a tag is parked only while it is outside the block
  always @(*) begin
    if (hold_valid[0]) assume (!inside_reg[hold_index[2:0]]);
    if (hold_valid[1]) assume (!inside_reg[hold_index[5:3]]);
    if (hold_valid[0] && hold_valid[1]) assume (hold_index[2:0] != hold_index[5:3]);
    if (disp_valid[0]) assume (!inside_reg[disp_index[2:0]]);
    if (disp_valid[1]) assume (!inside_reg[disp_index[5:3]]);
  end

  wire [1:0] replayed = lr_valid & lr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg <= {Tags{1'b0}};
    end else begin
      inside_reg <= (inside_reg |
                     ({7'd0, hold_valid[0]} << hold_index[2:0]) |
                     ({7'd0, hold_valid[1]} << hold_index[5:3])) &
          ~({7'd0, replayed[0]} << lr_tag[2:0]) &
          ~({7'd0, replayed[1]} << lr_tag[`HIC_TAG_W+:3]);
    end
  end

  hic_lock_hold #(
      .TAGS       (Tags),
      .INDEX_W    (3),
      .PORT_TAGS  (4),
      .WRITE_FIRST(2),
      .ENTRIES    (4),
      .CTX_W      (2),
      .LINE_W     (2),
      .LANES      (2)
  ) u_hold (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold_valid       (hold_valid),
      .hold_index       (hold_index),
      .hold_tag         ({5'd0, hold_index[5:3], 5'd0, hold_index[2:0]}),
      .hold_line        ({32'd0, hold_line[3:2], 32'd0, hold_line[1:0]}),
      .hold_full        (2'b00),
      .hold_wait        (hold_wait),
      .hold_ctx         (hold_ctx),
      .look_index       (disp_index),
      .disp_valid       (disp_valid),
      .disp_index       (disp_index),
      .disp_keep        (disp_keep),
      .flag_failed      (),
      .flag_expired     (),
      .ev_release       (ev_release),
      .ev_fail          (ev_fail),
      .ev_ctx           (ev_ctx),
      .ld_valid         (ld_valid),
      .ld_ok            (ld_ok),
      .ld_ctx           (ld_ctx),
      .ld_line          (ld_line),
      .fd_valid         (fd_valid),
      .alloc_retry      (alloc_retry),
      .alloc_wait       (),
      .write_wait       (),
      .cfg_alloc_timeout(32'd3),
      .ctx_waited       (),
      .admit            (admit),
      .lr_valid         (lr_valid),
      .lr_ready         (lr_ready),
      .lr_line          (lr_line),
      .lr_tag           (lr_tag),
      .lr_full          (lr_full)
  );

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  integer tag;

  always @(posedge clk) begin
    if (rst_n && started) begin
      for (tag = 0; tag < Tags; tag = tag + 1) begin
        // exactly one place for every tag inside, none for a tag outside
        assert ((u_hold.held_reg[tag] + (lr_valid[0] && lr_tag[2:0] == tag) +
                 (lr_valid[1] && lr_tag[`HIC_TAG_W+:3] == tag)) == {1'b0, inside_reg[tag]});
      end
      // a replay names a tag with its own line
      if (lr_valid[0]) assert (lr_tag[7:3] == 5'd0 && lr_line[`HIC_LINE_W-1:2] == 32'd0);
      if (lr_valid[1]) assert (lr_tag[`HIC_TAG_W+3+:5] == 5'd0);
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Allocation deadlines: exact expiry through the sweep
// ----------------------------------------------------------------------------
// Two lanes and four tags, with a time-out longer than the near span of the
// sweep, so every deadline reaches its low-bit compare through a sweep read.
// A tag parks again only on the lane that armed it, as a request does on the
// bank of its page. An armed tag must expire exactly when its full deadline
// is reached, unless a dispatch clears it first.
module hic_lock_deadline_fv (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] hold_valid,
    input wire [3:0] hold_index,
    input wire [3:0] hold_wait,
    input wire [3:0] hold_ctx,
    input wire [3:0] hold_line,
    input wire [1:0] disp_valid,
    input wire [3:0] disp_index,
    input wire [1:0] disp_keep,
    input wire [1:0] ev_release,
    input wire [1:0] ev_fail,
    input wire [3:0] ev_ctx,
    input wire       ld_valid,
    input wire       ld_ok,
    input wire [1:0] ld_ctx,
    input wire [1:0] ld_line,
    input wire       fd_valid,
    input wire       alloc_retry,
    input wire [1:0] admit,
    input wire [1:0] lr_ready
);

  localparam integer Tags = 4;
  localparam [31:0] Timeout = 32'd10;

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  wire [              1:0] lr_valid;
  wire [2*`HIC_LINE_W-1:0] lr_line;
  wire [ 2*`HIC_TAG_W-1:0] lr_tag;
  wire [              1:0] lr_full;

  reg  [         Tags-1:0] inside_reg;
  reg  [         Tags-1:0] arm_lane_reg;
  reg  [             31:0] cycle_reg;
  reg  [      32*Tags-1:0] deadline_reg;

  wire [              1:0] index0 = hold_index[1:0];
  wire [              1:0] index1 = hold_index[3:2];

  // environment: as for the hold proof, and an armed tag keeps its lane
  always @(*) begin
    if (hold_valid[0]) assume (!inside_reg[index0]);
    if (hold_valid[1]) assume (!inside_reg[index1]);
    if (hold_valid[0] && hold_valid[1]) assume (index0 != index1);
    if (disp_valid[0]) assume (!inside_reg[disp_index[1:0]]);
    if (disp_valid[1]) assume (!inside_reg[disp_index[3:2]]);
    if (hold_valid[0] && u_hold.armed_reg[index0]) assume (!arm_lane_reg[index0]);
    if (hold_valid[1] && u_hold.armed_reg[index1]) assume (arm_lane_reg[index1]);
  end

  wire [1:0] replayed = lr_valid & lr_ready;

  integer tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg   <= {Tags{1'b0}};
      arm_lane_reg <= {Tags{1'b0}};
      cycle_reg    <= 32'd0;
      deadline_reg <= {(32 * Tags) {1'b0}};
    end else begin
      inside_reg <= (inside_reg | ({3'd0, hold_valid[0]} << index0) |
                     ({3'd0, hold_valid[1]} << index1)) &
          ~({3'd0, replayed[0]} << lr_tag[1:0]) &
          ~({3'd0, replayed[1]} << lr_tag[`HIC_TAG_W+:2]);
      cycle_reg <= cycle_reg + 32'd1;
      for (tag = 0; tag < Tags; tag = tag + 1) begin
        if (u_hold.arm[tag]) begin
          deadline_reg[tag*32+:32] <= cycle_reg + Timeout;
          arm_lane_reg[tag] <= u_hold.park_lane[Tags+tag];
        end
      end
    end
  end

  hic_lock_hold #(
      .TAGS       (Tags),
      .INDEX_W    (2),
      .PORT_TAGS  (2),
      .WRITE_FIRST(1),
      .ENTRIES    (4),
      .CTX_W      (2),
      .LINE_W     (2),
      .LANES      (2)
  ) u_hold (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold_valid       (hold_valid),
      .hold_index       (hold_index),
      .hold_tag         ({6'd0, index1, 6'd0, index0}),
      .hold_line        ({32'd0, hold_line[3:2], 32'd0, hold_line[1:0]}),
      .hold_full        (2'b00),
      .hold_wait        (hold_wait),
      .hold_ctx         (hold_ctx),
      .look_index       (disp_index),
      .disp_valid       (disp_valid),
      .disp_index       (disp_index),
      .disp_keep        (disp_keep),
      .flag_failed      (),
      .flag_expired     (),
      .ev_release       (ev_release),
      .ev_fail          (ev_fail),
      .ev_ctx           (ev_ctx),
      .ld_valid         (ld_valid),
      .ld_ok            (ld_ok),
      .ld_ctx           (ld_ctx),
      .ld_line          (ld_line),
      .fd_valid         (fd_valid),
      .alloc_retry      (alloc_retry),
      .alloc_wait       (),
      .write_wait       (),
      .cfg_alloc_timeout(Timeout),
      .ctx_waited       (),
      .admit            (admit),
      .lr_valid         (lr_valid),
      .lr_ready         (lr_ready),
      .lr_line          (lr_line),
      .lr_tag           (lr_tag),
      .lr_full          (lr_full)
  );

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && started) begin
      for (tag = 0; tag < Tags; tag = tag + 1) begin
        if (u_hold.armed_reg[tag] && !u_hold.clear[tag]) begin
          assert (u_hold.expiring[tag] == (cycle_reg == deadline_reg[tag*32+:32]));
        end
      end
    end
  end

endmodule
