// ============================================================================
// hic_port_chk.sv : host handshakes, slots, burst order and hazards
// ============================================================================

`include "hic_defs.vh"

module hic_port_chk #(
    parameter integer ERR_DROP_W = 3,
    parameter integer RD_SLOTS   = `HIC_RD_SLOTS,
    parameter integer WR_SLOTS   = `HIC_WR_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // host port 0
    input wire [`HIC_ID_W-1:0] s0_awid,
    input wire [`HIC_ADDR_W-1:0] s0_awaddr,
    input wire [`HIC_LEN_W-1:0] s0_awlen,
    input wire [2:0] s0_awsize,
    input wire [1:0] s0_awburst,
    input wire s0_awvalid,
    input wire s0_awready,
    input wire [`HIC_DATA_W-1:0] s0_wdata,
    input wire [`HIC_STRB_W-1:0] s0_wstrb,
    input wire s0_wlast,
    input wire s0_wvalid,
    input wire s0_wready,
    input wire [`HIC_ID_W-1:0] s0_bid,
    input wire [1:0] s0_bresp,
    input wire s0_bvalid,
    input wire s0_bready,
    input wire [`HIC_ID_W-1:0] s0_arid,
    input wire [`HIC_ADDR_W-1:0] s0_araddr,
    input wire [`HIC_LEN_W-1:0] s0_arlen,
    input wire [2:0] s0_arsize,
    input wire [1:0] s0_arburst,
    input wire s0_arvalid,
    input wire s0_arready,
    input wire [`HIC_ID_W-1:0] s0_rid,
    input wire [`HIC_DATA_W-1:0] s0_rdata,
    input wire [1:0] s0_rresp,
    input wire s0_rlast,
    input wire s0_rvalid,
    input wire s0_rready,
    // host port 1
    input wire [`HIC_ID_W-1:0] s1_awid,
    input wire [`HIC_ADDR_W-1:0] s1_awaddr,
    input wire [`HIC_LEN_W-1:0] s1_awlen,
    input wire [2:0] s1_awsize,
    input wire [1:0] s1_awburst,
    input wire s1_awvalid,
    input wire s1_awready,
    input wire [`HIC_DATA_W-1:0] s1_wdata,
    input wire [`HIC_STRB_W-1:0] s1_wstrb,
    input wire s1_wlast,
    input wire s1_wvalid,
    input wire s1_wready,
    input wire [`HIC_ID_W-1:0] s1_bid,
    input wire [1:0] s1_bresp,
    input wire s1_bvalid,
    input wire s1_bready,
    input wire [`HIC_ID_W-1:0] s1_arid,
    input wire [`HIC_ADDR_W-1:0] s1_araddr,
    input wire [`HIC_LEN_W-1:0] s1_arlen,
    input wire [2:0] s1_arsize,
    input wire [1:0] s1_arburst,
    input wire s1_arvalid,
    input wire s1_arready,
    input wire [`HIC_ID_W-1:0] s1_rid,
    input wire [`HIC_DATA_W-1:0] s1_rdata,
    input wire [1:0] s1_rresp,
    input wire s1_rlast,
    input wire s1_rvalid,
    input wire s1_rready,

    // unit lanes
    input wire [             4-1:0] lq_valid,
    input wire [             4-1:0] lq_ready,
    input wire [ 4*`HIC_LINE_W-1:0] lq_line,
    input wire [  4*`HIC_TAG_W-1:0] lq_tag,
    input wire [             4-1:0] lq_full,
    input wire [             4-1:0] pc_valid,
    input wire [  4*`HIC_TAG_W-1:0] pc_tag,
    input wire [             2-1:0] rr_valid,
    input wire [ 2*`HIC_SLOT_W-1:0] rr_slot,
    input wire [             2-1:0] br_valid,
    input wire [2*`HIC_WSLOT_W-1:0] br_slot,
    input wire [             2-1:0] wd_req,
    input wire [2*`HIC_WSLOT_W-1:0] wd_slot,
    input wire                      fr_valid,
    input wire                      fr_ready,
    input wire [    `HIC_TAG_W-1:0] fr_tag,
    input wire [   `HIC_DATA_W-1:0] fr_data,
    input wire [               1:0] fr_resp,
    input wire                      fb_valid,
    input wire [    `HIC_TAG_W-1:0] fb_tag,
    input wire [             3-1:0] ir_valid,
    input wire [  3*`HIC_ERR_W-1:0] ir_rec,
    input wire [             3-1:0] ir_host,
    input wire [  3*ERR_DROP_W-1:0] ir_drop,
    input wire [             3-1:0] ir_res_valid,
    input wire [  3*`HIC_ERR_W-1:0] ir_res_rec,
    input wire [  3*ERR_DROP_W-1:0] ir_res_drop,
    input wire                      err_valid,
    input wire [    `HIC_ERR_W-1:0] err_rec,
    input wire [    ERR_DROP_W-1:0] err_drop,
    input wire [               1:0] ev_rd_lines,
    input wire [               1:0] ev_wr_lines,
    input wire                      port_idle,

    // internal state
    input wire [      RD_SLOTS-1:0] rd0_slot_free,
    input wire [      RD_SLOTS-1:0] rd1_slot_free,
    input wire [      WR_SLOTS-1:0] wr0_slot_free,
    input wire [      WR_SLOTS-1:0] wr1_slot_free,
    input wire [      RD_SLOTS-1:0] rd0_txn_valid,
    input wire [      RD_SLOTS-1:0] rd1_txn_valid,
    input wire [      RD_SLOTS-1:0] rd0_id_head,
    input wire [      RD_SLOTS-1:0] rd1_id_head,
    input wire [      RD_SLOTS-1:0] rd0_order_free,
    input wire [      RD_SLOTS-1:0] rd1_order_free,
    input wire [      WR_SLOTS-1:0] wr0_txn_valid,
    input wire [      WR_SLOTS-1:0] wr1_txn_valid,
    input wire [      WR_SLOTS-1:0] wr0_id_head,
    input wire [      WR_SLOTS-1:0] wr1_id_head,
    input wire                       wr0_buffered,
    input wire                       wr1_buffered,
    input wire [$clog2(WR_SLOTS)-1:0] wr0_buffer_slot,
    input wire [$clog2(WR_SLOTS)-1:0] wr1_buffer_slot,
    input wire [$clog2(RD_SLOTS)-1:0] rd0_new_txn,
    input wire [$clog2(RD_SLOTS)-1:0] rd1_new_txn,
    input wire [$clog2(RD_SLOTS)-1:0] rd0_issue_txn,
    input wire [$clog2(RD_SLOTS)-1:0] rd1_issue_txn,
    input wire [$clog2(RD_SLOTS)-1:0] rd0_issue_slot,
    input wire [$clog2(RD_SLOTS)-1:0] rd1_issue_slot,
    input wire                       rd0_real,
    input wire                       rd0_issue,
    input wire                       rd1_issue,
    input wire                       rd0_forward_starved,
    input wire                       rd1_forward_starved,
    input wire                       rd1_real,
    input wire                       wr0_real,
    input wire                       wr1_real,
    input wire [    2*RD_SLOTS-1:0] haz_rd_valid,
    input wire [    2*WR_SLOTS-1:0] haz_wr_valid,
    input wire [    2*RD_SLOTS-1:0] release_rd,
    input wire [    2*WR_SLOTS-1:0] release_wr,

    // error queue
    input wire [           8-1:0] err_lane_valid,
    input wire [8*`HIC_ERR_W-1:0] err_lane_rec,
    input wire [           8-1:0] err_push,
    input wire [             3:0] err_push_count,
    input wire [             3:0] err_drop_count,
    input wire [             3:0] err_count,
    input wire [             3:0] err_free,
    input wire                    err_pop
);

  localparam integer Ids = 1 << `HIC_ID_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset history must be known before the first clock edge, so this
  // testbench flag starts from a declared value. A property that reads a
  // past value holds only once rst_n was high at the edge before, because
  // after a reset of one edge that value is from before the reset.
  /* verilator lint_off PROCASSINIT */
  logic running = 1'b0;
  logic reset_held = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) running <= rst_n;
  always_ff @(posedge clk) reset_held <= !rst_n;

  // ----------------------------------------------------------------------------
  // Host-side shadow state
  // ----------------------------------------------------------------------------
  wire [1:0] ar_fire = {s1_arvalid && s1_arready, s0_arvalid && s0_arready};
  wire [1:0] aw_fire = {s1_awvalid && s1_awready, s0_awvalid && s0_awready};
  wire [1:0] r_fire = {s1_rvalid && s1_rready, s0_rvalid && s0_rready};
  wire [1:0] b_fire = {s1_bvalid && s1_bready, s0_bvalid && s0_bready};
  wire [1:0] w_fire = {s1_wvalid && s1_wready, s0_wvalid && s0_wready};
  wire [`HIC_ID_W-1:0] ar_id[2];
  wire [`HIC_ID_W-1:0] aw_id[2];
  wire [`HIC_ID_W-1:0] r_id[2];
  wire [`HIC_ID_W-1:0] b_id[2];
  wire [`HIC_LEN_W-1:0] ar_len[2];
  wire [`HIC_LEN_W-1:0] aw_len[2];
  wire r_last[2];

  assign ar_id[0]  = s0_arid;
  assign ar_id[1]  = s1_arid;
  assign aw_id[0]  = s0_awid;
  assign aw_id[1]  = s1_awid;
  assign r_id[0]   = s0_rid;
  assign r_id[1]   = s1_rid;
  assign b_id[0]   = s0_bid;
  assign b_id[1]   = s1_bid;
  assign ar_len[0] = s0_arlen;
  assign ar_len[1] = s1_arlen;
  assign aw_len[0] = s0_awlen;
  assign aw_len[1] = s1_awlen;
  assign r_last[0] = s0_rlast;
  assign r_last[1] = s1_rlast;

  int unsigned ar_count[2][Ids];
  int unsigned aw_count[2][Ids];
  int unsigned ar_lengths[2][Ids][$];
  int unsigned aw_lengths[2][$];
  int unsigned r_beat[2];
  int unsigned w_beat[2];
  bit in_burst[2];
  bit [`HIC_ID_W-1:0] burst_id[2];
  bit r_last_due[2];
  bit w_last_due[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      r_last_due[p] = 1'b0;
      if (ar_lengths[p][r_id[p]].size() != 0) begin
        r_last_due[p] = (r_beat[p] == ar_lengths[p][r_id[p]][0]);
      end
      w_last_due[p] = (aw_lengths[p].size() != 0) && (w_beat[p] == aw_lengths[p][0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        for (int id = 0; id < Ids; id++) begin
          ar_count[p][id] = 0;
          aw_count[p][id] = 0;
          ar_lengths[p][id].delete();
        end
        aw_lengths[p].delete();
        r_beat[p]   = 0;
        w_beat[p]   = 0;
        in_burst[p] = 1'b0;
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (r_fire[p] && ar_count[p][r_id[p]] != 0) begin
          in_burst[p] = !r_last[p];
          burst_id[p] = r_id[p];
          r_beat[p]   = r_last[p] ? 0 : r_beat[p] + 1;
          if (r_last[p]) begin
            ar_count[p][r_id[p]]--;
            void'(ar_lengths[p][r_id[p]].pop_front());
          end
        end
        if (b_fire[p] && aw_count[p][b_id[p]] != 0) begin
          aw_count[p][b_id[p]]--;
        end
        if (w_fire[p] && aw_lengths[p].size() != 0) begin
          if (w_beat[p] == aw_lengths[p][0]) begin
            w_beat[p] = 0;
            void'(aw_lengths[p].pop_front());
          end else begin
            w_beat[p]++;
          end
        end
        if (ar_fire[p]) begin
          ar_count[p][ar_id[p]]++;
          ar_lengths[p][ar_id[p]].push_back(ar_len[p]);
        end
        if (aw_fire[p]) begin
          aw_count[p][aw_id[p]]++;
          aw_lengths[p].push_back(aw_len[p]);
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Host channel handshakes
  // ----------------------------------------------------------------------------
  `define HIC_PORT_CHK_HOST(P)                                                    \
  aw_hold_``P : assert property (s``P``_awvalid && !s``P``_awready |=>          \
      s``P``_awvalid && $stable({s``P``_awid, s``P``_awaddr, s``P``_awlen,      \
                                 s``P``_awsize, s``P``_awburst}));              \
  w_hold_``P : assert property (s``P``_wvalid && !s``P``_wready |=>             \
      s``P``_wvalid && $stable({s``P``_wdata, s``P``_wstrb, s``P``_wlast}));    \
  ar_hold_``P : assert property (s``P``_arvalid && !s``P``_arready |=>          \
      s``P``_arvalid && $stable({s``P``_arid, s``P``_araddr, s``P``_arlen,      \
                                 s``P``_arsize, s``P``_arburst}));              \
  r_hold_``P : assert property (s``P``_rvalid && !s``P``_rready |=>             \
      s``P``_rvalid && $stable({s``P``_rid, s``P``_rdata, s``P``_rresp,         \
                                s``P``_rlast}));                                \
  b_hold_``P : assert property (s``P``_bvalid && !s``P``_bready |=>             \
      s``P``_bvalid && $stable({s``P``_bid, s``P``_bresp}));                    \
  r_outstanding_``P : assert property (s``P``_rvalid |->                        \
      ar_count[P][s``P``_rid] != 0);                                            \
  b_outstanding_``P : assert property (s``P``_bvalid |->                        \
      aw_count[P][s``P``_bid] != 0);                                            \
  r_back_to_back_``P : assert property (s``P``_rvalid && in_burst[P] |->        \
      s``P``_rid == burst_id[P]);                                               \
  r_last_``P : assert property (s``P``_rvalid |-> s``P``_rlast == r_last_due[P]);\
  w_last_``P : assert property (s``P``_wvalid && s``P``_wready |-> s``P``_wlast == w_last_due[P]);\
  okay_only_``P : assert property (s``P``_rvalid |-> s``P``_rresp != `HIC_RESP_EXOKAY);\
  reset_quiet_``P : assert property (@(posedge clk) !rst_n |->                  \
      !s``P``_awready && !s``P``_wready && !s``P``_arready && !s``P``_rvalid && \
      !s``P``_bvalid)

  `HIC_PORT_CHK_HOST(0);
  `HIC_PORT_CHK_HOST(1);

  // ----------------------------------------------------------------------------
  // Slot shadow
  // ----------------------------------------------------------------------------
  // A slot is busy from its lookup handshake until its completion arrives.
  bit [RD_SLOTS-1:0] rd_busy[2];
  bit [WR_SLOTS-1:0] wr_busy[2];
  // busy in the previous cycle, so a record in the cycle after its line's
  // completion still finds the slot
  bit [RD_SLOTS-1:0] rd_busy_last[2];
  bit [WR_SLOTS-1:0] wr_busy_last[2];
  bit [`HIC_LINE_W-1:0] tag_line[1 << `HIC_TAG_W];
  int unsigned line_reads[bit [`HIC_LINE_W-1:0]];
  int unsigned line_writes[bit [`HIC_LINE_W-1:0]];
  bit [3:0] lq_fire;
  bit [3:0] lq_fresh;
  bit [3:0] lq_ordered;
  bit [3:0] pc_known;
  bit [1:0] rr_known;
  bit [1:0] br_known;
  bit [1:0] wd_known;
  bit fr_known;
  bit fb_known;
  bit [1:0] wr_buffered_ok;
  int unsigned wr_buffered[2];
  int unsigned wr_presented[2];
  wire [1:0] wr_buffer_push = {wr1_buffered, wr0_buffered};

  function automatic bit [`HIC_TAG_W-1:0] lane_tag(input bit [4*`HIC_TAG_W-1:0] tags,
                                                   input int lane);
    return tags[lane*`HIC_TAG_W+:`HIC_TAG_W];
  endfunction

  // A reduced port must never name a slot beyond its own count.
  function automatic bit tag_in_range(input bit [`HIC_TAG_W-1:0] tag);
    if (tag[`HIC_TAG_WRITE]) begin
      return tag[`HIC_WSLOT_W-1:0] < WR_SLOTS;
    end
    return tag[`HIC_SLOT_W-1:0] < RD_SLOTS;
  endfunction

  function automatic bit tag_busy(input bit [`HIC_TAG_W-1:0] tag);
    if (tag[`HIC_TAG_WRITE]) begin
      return wr_busy[tag[`HIC_TAG_PORT]][tag[`HIC_WSLOT_W-1:0]];
    end
    return rd_busy[tag[`HIC_TAG_PORT]][tag[`HIC_SLOT_W-1:0]];
  endfunction

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      bit [ `HIC_TAG_W-1:0] tag;
      bit [`HIC_LINE_W-1:0] line;
      tag = lane_tag(lq_tag, s);
      line = lq_line[s*`HIC_LINE_W+:`HIC_LINE_W];
      lq_fire[s] = lq_valid[s] && lq_ready[s];
      lq_fresh[s] = tag_in_range(tag) && !tag_busy(tag) && (tag[`HIC_TAG_PORT] == s[1]) &&
          (tag[`HIC_TAG_WRITE] == s[0]) && (!tag[`HIC_TAG_WRITE] || !tag[`HIC_SLOT_W-1]);
      lq_ordered[s] = !line_writes.exists(line) &&
          (!tag[`HIC_TAG_WRITE] || !line_reads.exists(line));
      pc_known[s] = tag_busy(lane_tag(pc_tag, s));
    end
    for (int p = 0; p < 2; p++) begin
      rr_known[p] = rd_busy[p][rr_slot[p*`HIC_SLOT_W+:`HIC_SLOT_W]];
      br_known[p] = wr_busy[p][br_slot[p*`HIC_WSLOT_W+:`HIC_WSLOT_W]];
      wd_known[p] = wr_busy[p][wd_slot[p*`HIC_WSLOT_W+:`HIC_WSLOT_W]];
      wr_buffered_ok[p] = wr_presented[p] < wr_buffered[p];
    end
    fr_known = !fr_tag[`HIC_TAG_WRITE] && tag_busy(fr_tag);
    fb_known = fb_tag[`HIC_TAG_WRITE] && tag_busy(fb_tag);
  end

  task automatic line_done(input bit [`HIC_TAG_W-1:0] tag);
    bit [`HIC_LINE_W-1:0] line;
    line = tag_line[tag];
    if (tag[`HIC_TAG_WRITE]) begin
      wr_busy[tag[`HIC_TAG_PORT]][tag[`HIC_WSLOT_W-1:0]] = 1'b0;
      if (line_writes.exists(line)) begin
        line_writes[line] = line_writes[line] - 1;
        if (line_writes[line] == 0) line_writes.delete(line);
      end
    end else begin
      rd_busy[tag[`HIC_TAG_PORT]][tag[`HIC_SLOT_W-1:0]] = 1'b0;
      if (line_reads.exists(line)) begin
        line_reads[line] = line_reads[line] - 1;
        if (line_reads[line] == 0) line_reads.delete(line);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy = '{default: '0};
      wr_busy = '{default: '0};
      rd_busy_last = '{default: '0};
      wr_busy_last = '{default: '0};
      line_reads.delete();
      line_writes.delete();
      wr_buffered  = '{default: 0};
      wr_presented = '{default: 0};
    end else begin
      rd_busy_last = rd_busy;
      wr_busy_last = wr_busy;
      for (int k = 0; k < 4; k++) begin
        if (pc_valid[k] && pc_known[k]) line_done(lane_tag(pc_tag, k));
      end
      if (fr_valid && fr_ready && fr_known) line_done(fr_tag);
      if (fb_valid && fb_known) line_done(fb_tag);
      for (int p = 0; p < 2; p++) begin
        if (rr_valid[p] && rr_known[p]) begin
          line_done({p[0], 1'b0, rr_slot[p*`HIC_SLOT_W+:`HIC_SLOT_W]});
        end
        if (br_valid[p] && br_known[p]) begin
          line_done({p[0], 2'b10, br_slot[p*`HIC_WSLOT_W+:`HIC_WSLOT_W]});
        end
        if (wr_buffer_push[p]) wr_buffered[p]++;
        if (lq_fire[2*p+1]) wr_presented[p]++;
      end
      for (int s = 0; s < 4; s++) begin
        if (lq_fire[s]) begin
          bit [ `HIC_TAG_W-1:0] tag;
          bit [`HIC_LINE_W-1:0] line;
          tag = lane_tag(lq_tag, s);
          line = lq_line[s*`HIC_LINE_W+:`HIC_LINE_W];
          tag_line[tag] = line;
          if (tag[`HIC_TAG_WRITE]) begin
            wr_busy[tag[`HIC_TAG_PORT]][tag[`HIC_WSLOT_W-1:0]] = 1'b1;
            line_writes[line] = line_writes.exists(line) ? line_writes[line] + 1 : 1;
          end else begin
            rd_busy[tag[`HIC_TAG_PORT]][tag[`HIC_SLOT_W-1:0]] = 1'b1;
            line_reads[line] = line_reads.exists(line) ? line_reads[line] + 1 : 1;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Lookup stream and completion lanes
  // ----------------------------------------------------------------------------
  for (genvar s = 0; s < 4; s++) begin : g_stream
    lq_hold :
    assert property (lq_valid[s] && !lq_ready[s] |=> lq_valid[s] && $stable(
        {lq_line[s*`HIC_LINE_W+:`HIC_LINE_W], lq_tag[s*`HIC_TAG_W+:`HIC_TAG_W]}
    ));
    lq_slot_fresh :
    assert property (lq_valid[s] |-> lq_fresh[s]);
    lq_hazard_free :
    assert property (lq_fire[s] |-> lq_ordered[s]);
    pc_slot_busy :
    assert property (pc_valid[s] |-> pc_known[s]);
    lq_reset_quiet :
    assert property (@(posedge clk) !rst_n && reset_held |-> !lq_valid[s]);
  end

  for (genvar p = 0; p < 2; p++) begin : g_lane
    rr_slot_busy :
    assert property (rr_valid[p] |-> rr_known[p]);
    br_slot_busy :
    assert property (br_valid[p] |-> br_known[p]);
    wd_slot_busy :
    assert property (wd_req[p] |-> wd_known[p]);
    write_data_first :
    assert property (lq_valid[2*p+1] |-> wr_buffered_ok[p]);
  end

  // ----------------------------------------------------------------------------
  // Forwarded lines and full-strobe flags
  // ----------------------------------------------------------------------------
  fr_hold :
  assert property (fr_valid && !fr_ready |=> fr_valid && $stable({fr_tag, fr_data, fr_resp}));
  fr_slot_busy :
  assert property (fr_valid |-> fr_known);
  // A forwarded line waits only for a downstream return to the same port.
  fr_merge :
  assert property (fr_ready == !rr_valid[fr_tag[`HIC_TAG_PORT]]);
  // A forwarded line that waits too long stops the issue of read lines.
  fr_starved_rd0 :
  assert property (rd0_forward_starved |-> !rd0_issue);
  fr_starved_rd1 :
  assert property (rd1_forward_starved |-> !rd1_issue);

  // far write completions
  fb_slot_busy :
  assert property (fb_valid |-> fb_known);

  // The strobes of every buffered write line, by its write buffer slot.
  // Lines of a channel may be presented in any order that the hazard table
  // allows.
  bit full_expected[2][WR_SLOTS];
  bit full_known[2][WR_SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      full_known = '{default: '0};
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (lq_fire[2*p+1]) full_known[p][lq_tag[(2*p+1)*`HIC_TAG_W+:$clog2(WR_SLOTS)]] = 1'b0;
      end
      if (wr0_buffered) begin
        full_expected[0][wr0_buffer_slot] = &s0_wstrb;
        full_known[0][wr0_buffer_slot] = 1'b1;
      end
      if (wr1_buffered) begin
        full_expected[1][wr1_buffer_slot] = &s1_wstrb;
        full_known[1][wr1_buffer_slot] = 1'b1;
      end
    end
  end

  lq_full_reads_low :
  assert property (!lq_full[0] && !lq_full[2]);
  for (genvar p = 0; p < 2; p++) begin : g_full
    lq_full_hold :
    assert property (lq_valid[2*p+1] && !lq_ready[2*p+1] |=> $stable(lq_full[2*p+1]));
    wire [$clog2(WR_SLOTS)-1:0] full_slot = lq_tag[(2*p+1)*`HIC_TAG_W+:$clog2(WR_SLOTS)];
    lq_full_buffered :
    assert property (lq_valid[2*p+1] |-> full_known[p][full_slot]);
    lq_full_strobes :
    assert property (lq_valid[2*p+1] |-> lq_full[2*p+1] == full_expected[p][full_slot]);
  end

  pc_lanes_distinct :
  assert property (
      !(pc_valid[0] && pc_valid[1] && pc_tag[7:0] == pc_tag[15:8]) &&
      !(pc_valid[0] && pc_valid[2] && pc_tag[7:0] == pc_tag[23:16]) &&
      !(pc_valid[0] && pc_valid[3] && pc_tag[7:0] == pc_tag[31:24]) &&
      !(pc_valid[1] && pc_valid[2] && pc_tag[15:8] == pc_tag[23:16]) &&
      !(pc_valid[1] && pc_valid[3] && pc_tag[15:8] == pc_tag[31:24]) &&
      !(pc_valid[2] && pc_valid[3] && pc_tag[23:16] == pc_tag[31:24]));

  // ----------------------------------------------------------------------------
  // Record ID resolution
  // ----------------------------------------------------------------------------
  // W beats are buffered burst by burst in acceptance order, so the AXI ID of
  // each write slot is known from the host handshakes alone. Read lines leave
  // burst by burst, though not in acceptance order, so the ID of a read slot
  // is the one its burst had at its AR handshake.
  typedef struct {
    bit [`HIC_ID_W-1:0] id;
    int unsigned lines;
  } burst_t;
  burst_t write_bursts[2][$];
  bit [`HIC_ID_W-1:0] tag_id[1 << `HIC_TAG_W];
  bit [`HIC_ID_W-1:0] read_txn_id[2][RD_SLOTS];
  wire [1:0] read_real = {rd1_real, rd0_real};
  wire [1:0] write_real = {wr1_real, wr0_real};
  wire [1:0] read_issue = {rd1_issue, rd0_issue};
  wire [2*$clog2(RD_SLOTS)-1:0] read_new_txn = {rd1_new_txn, rd0_new_txn};
  wire [2*$clog2(RD_SLOTS)-1:0] read_issue_txn = {rd1_issue_txn, rd0_issue_txn};
  wire [2*$clog2(RD_SLOTS)-1:0] read_issue_slot = {rd1_issue_slot, rd0_issue_slot};
  wire [2*$clog2(WR_SLOTS)-1:0] write_buffer_slot = {wr1_buffer_slot, wr0_buffer_slot};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) write_bursts[p].delete();
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (wr_buffer_push[p] && write_bursts[p].size() != 0) begin
          tag_id[{p[0], 2'b10, `HIC_WSLOT_W'(write_buffer_slot[p*$clog2(WR_SLOTS)+:
                                                               $clog2(WR_SLOTS)])}] =
              write_bursts[p][0].id;
          write_bursts[p][0].lines--;
          if (write_bursts[p][0].lines == 0) void'(write_bursts[p].pop_front());
        end
        // a burst may leave in its own AR cycle
        if (read_real[p])
          read_txn_id[p][read_new_txn[p*$clog2(RD_SLOTS)+:$clog2(RD_SLOTS)]] = ar_id[p];
        if (read_issue[p]) begin
          tag_id[{p[0], 1'b0, `HIC_SLOT_W'(read_issue_slot[p*$clog2(RD_SLOTS)+:
                                                          $clog2(RD_SLOTS)])}] =
              read_txn_id[p][read_issue_txn[p*$clog2(RD_SLOTS)+:$clog2(RD_SLOTS)]];
        end
        if (write_real[p]) write_bursts[p].push_back('{aw_id[p], int'(aw_len[p]) + 1});
      end
    end
  end

  function automatic bit record_names_line(input bit [`HIC_ERR_W-1:0] record);
    bit [7:0] code;
    code = record[`HIC_ERR_CODE];
    return (code == `HIC_EC_NOT_IMPL) || (code == `HIC_EC_PINNED) ||
        (code == `HIC_EC_ALLOC_TO) || ((code == `HIC_EC_META_UNC) && record[0]) ||
        (((code == `HIC_EC_DEM_RD) || (code == `HIC_EC_DEM_WR)) && record[2]);
  endfunction

  function automatic bit tag_live(input bit [`HIC_TAG_W-1:0] tag);
    if (tag[`HIC_TAG_WRITE]) begin
      return wr_busy[tag[`HIC_TAG_PORT]][tag[`HIC_WSLOT_W-1:0]] ||
          wr_busy_last[tag[`HIC_TAG_PORT]][tag[`HIC_WSLOT_W-1:0]];
    end
    return rd_busy[tag[`HIC_TAG_PORT]][tag[`HIC_SLOT_W-1:0]] ||
        rd_busy_last[tag[`HIC_TAG_PORT]][tag[`HIC_SLOT_W-1:0]];
  endfunction

  // Lanes are mcache, lock and far. Each comes out one cycle later, with the
  // ID of a failed host line taken from the bursts seen on the host ports.
  // Each lane samples its inputs into its own registers. With $past under |=>
  // in this loop, Verilator 5.052 reported failures on the idle far lane.
  for (genvar lane = 0; lane < 3; lane++) begin : g_resolve
    wire [`HIC_ERR_W-1:0] record = ir_rec[lane*`HIC_ERR_W+:`HIC_ERR_W];
    wire [`HIC_ERR_W-1:0] result = ir_res_rec[lane*`HIC_ERR_W+:`HIC_ERR_W];
    wire [ERR_DROP_W-1:0] drop = ir_drop[lane*ERR_DROP_W+:ERR_DROP_W];
    wire [ERR_DROP_W-1:0] result_drop = ir_res_drop[lane*ERR_DROP_W+:ERR_DROP_W];
    wire [`HIC_TAG_W-1:0] tag = record[`HIC_ERR_ID];
    wire names_line = ir_valid[lane] && ir_host[lane] && record_names_line(record);

    bit                  sampled_live;
    bit                  sampled_valid;
    bit [ERR_DROP_W-1:0] sampled_drop;
    bit [`HIC_ERR_W-1:0] sampled_record;
    bit                  sampled_line;
    bit [ `HIC_ID_W-1:0] sampled_id;

    always @(posedge clk) begin
      sampled_live   <= rst_n;
      sampled_valid  <= ir_valid[lane];
      sampled_drop   <= drop;
      sampled_record <= record;
      sampled_line   <= names_line;
      sampled_id     <= tag_id[tag];
    end

    ir_lane_delay :
    assert property (sampled_live |->
                     {ir_res_valid[lane], result_drop} == {sampled_valid, sampled_drop});
    ir_fields_kept :
    assert property (sampled_live && sampled_valid |->
                     {result[`HIC_ERR_CODE], result[`HIC_ERR_PORT:0]} ==
                     {sampled_record[`HIC_ERR_CODE], sampled_record[`HIC_ERR_PORT:0]});
    ir_other_id_kept :
    assert property (sampled_live && sampled_valid && !sampled_line |->
                     result[`HIC_ERR_ID] == sampled_record[`HIC_ERR_ID]);
    ir_tag_live :
    assert property (names_line |-> tag_live(tag));
    ir_tag_direction :
    assert property (names_line |->
                     {tag[`HIC_TAG_PORT], tag[`HIC_TAG_WRITE]} ==
                     {record[`HIC_ERR_PORT], record[`HIC_ERR_WRITE]});
    ir_id_resolved :
    assert property (sampled_live && sampled_line |-> result[`HIC_ERR_ID] == sampled_id);
  end

  // ----------------------------------------------------------------------------
  // Line counters
  // ----------------------------------------------------------------------------
  // Write lines are owed from the B handshake until the counter lane reports
  // them, and the debt is settled whenever the port reports idle.
  int unsigned aw_lines[2][Ids][$];
  longint wr_lines_owed;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        for (int id = 0; id < Ids; id++) aw_lines[p][id].delete();
      end
      wr_lines_owed = 0;
    end else begin
      wr_lines_owed -= ev_wr_lines;
      for (int p = 0; p < 2; p++) begin
        if (b_fire[p] && aw_lines[p][b_id[p]].size() != 0) begin
          wr_lines_owed += aw_lines[p][b_id[p]].pop_front();
        end
        if (aw_fire[p]) aw_lines[p][aw_id[p]].push_back(int'(aw_len[p]) + 1);
      end
    end
  end

  rd_lines_counted :
  assert property (running |-> ev_rd_lines == $past({1'b0, r_fire[0]} + {1'b0, r_fire[1]}));
  wr_lines_not_early :
  assert property (wr_lines_owed >= 0);
  wr_lines_settled :
  assert property (port_idle |-> wr_lines_owed == 0);

  // ----------------------------------------------------------------------------
  // Error queue
  // ----------------------------------------------------------------------------
  // Lanes 4 to 7 hold port-answered records, which wait in their channel
  // instead of being dropped. They enter after the failed lines, in round
  // robin order from the lane after the last one admitted.
  bit [`HIC_ERR_W-1:0] err_model[$];
  bit [`HIC_ERR_W-1:0] err_expected;
  int answer_next;
  int answer_waiting[4];

  always @(posedge clk) begin
    int lane;
    if (!rst_n) begin
      err_model.delete();
      answer_next = 0;
      for (int answer = 0; answer < 4; answer++) answer_waiting[answer] = 0;
    end else begin
      if (err_pop && err_model.size() != 0) err_expected = err_model.pop_front();
      for (lane = 0; lane < 4; lane++) begin
        if (err_push[lane]) err_model.push_back(err_lane_rec[lane*`HIC_ERR_W+:`HIC_ERR_W]);
      end
      lane = answer_next;
      for (int turn = 0; turn < 4; turn++) begin
        if (err_push[4+lane]) begin
          err_model.push_back(err_lane_rec[(4+lane)*`HIC_ERR_W+:`HIC_ERR_W]);
          answer_next = (lane + 1) % 4;
        end
        lane = (lane + 1) % 4;
      end
      // admissions since each waiting answer lane was first refused
      for (int answer = 0; answer < 4; answer++) begin
        if (!err_lane_valid[4+answer] || err_push[4+answer]) answer_waiting[answer] = 0;
        else answer_waiting[answer] += $countones(err_push[7:4]);
      end
    end
  end

  err_queue_no_overflow :
  assert property (err_push_count <= err_free);
  err_queue_model_count :
  assert property (err_model.size() == err_count);
  err_line_kept_or_dropped :
  assert property ($countones(err_lane_valid[3:0] & ~err_push[3:0]) == err_drop_count);
  err_drop_fits :
  assert property (err_drop_count < (1 << ERR_DROP_W));
  err_drop_reported :
  assert property (running |-> err_drop == $past(err_drop_count[ERR_DROP_W-1:0]));
  err_pop_nonempty :
  assert property (err_pop |-> err_count != 0);
  err_order_kept :
  assert property (err_valid |-> err_rec == err_expected);
  // hic_cfg serves three lanes in round robin and holds one record per lane
  // A waiting port-answered record is admitted before every other answer
  // lane has been admitted twice.
  for (genvar answer = 0; answer < 4; answer++) begin : g_answer_fair
    err_answer_fair :
    assert property (answer_waiting[answer] <= 3);
  end
  err_lane_paced :
  assert property (err_valid |=> !err_valid [* 2]);

  for (genvar lane = 4; lane < 8; lane++) begin : g_err_answer
    err_answer_held :
    assert property (err_lane_valid[lane] && !err_push[lane] |=> err_lane_valid[lane] && $stable(
        err_lane_rec[lane*`HIC_ERR_W+:`HIC_ERR_W]
    ));
  end

  err_answer_stall :
  assert property (!(err_lane_valid[4] && s0_awready) && !(err_lane_valid[5] && s0_arready) &&
                   !(err_lane_valid[6] && s1_awready) && !(err_lane_valid[7] && s1_arready));

  // ----------------------------------------------------------------------------
  // Internal invariants
  // ----------------------------------------------------------------------------
  rd0_busy_allocated :
  assert property ((rd_busy[0] & rd0_slot_free) == '0);
  rd1_busy_allocated :
  assert property ((rd_busy[1] & rd1_slot_free) == '0);
  wr0_busy_allocated :
  assert property ((wr_busy[0] & wr0_slot_free) == '0);
  wr1_busy_allocated :
  assert property ((wr_busy[1] & wr1_slot_free) == '0);
  rd0_head_valid :
  assert property ((rd0_id_head & ~rd0_txn_valid) == '0);
  rd1_head_valid :
  assert property ((rd1_id_head & ~rd1_txn_valid) == '0);
  // a read burst whose ID list release is pending is not reused
  rd0_release_done :
  assert property ((rd0_order_free & rd0_txn_valid) == '0);
  rd1_release_done :
  assert property ((rd1_order_free & rd1_txn_valid) == '0);
  wr0_head_valid :
  assert property ((wr0_id_head & ~wr0_txn_valid) == '0);
  wr1_head_valid :
  assert property ((wr1_id_head & ~wr1_txn_valid) == '0);
  rd_release_live :
  assert property ((release_rd & ~haz_rd_valid) == '0);
  wr_release_live :
  assert property ((release_wr & ~haz_wr_valid) == '0);
  // The release pulse is registered, so an entry may outlive its transaction
  // by exactly the release cycle.
  rd_entry_owned :
  assert property ((haz_rd_valid & ~release_rd & ~{rd1_txn_valid, rd0_txn_valid}) == '0);
  wr_entry_owned :
  assert property ((haz_wr_valid & ~release_wr & ~{wr1_txn_valid, wr0_txn_valid}) == '0);

endmodule

`ifndef HIC_GLS_PORT
bind hic_port hic_port_chk #(
    .ERR_DROP_W(ERR_DROP_W),
    .RD_SLOTS  (RD_SLOTS),
    .WR_SLOTS  (WR_SLOTS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s0_awid(s0_awid),
    .s0_awaddr(s0_awaddr),
    .s0_awlen(s0_awlen),
    .s0_awsize(s0_awsize),
    .s0_awburst(s0_awburst),
    .s0_awvalid(s0_awvalid),
    .s0_awready(s0_awready),
    .s0_wdata(s0_wdata),
    .s0_wstrb(s0_wstrb),
    .s0_wlast(s0_wlast),
    .s0_wvalid(s0_wvalid),
    .s0_wready(s0_wready),
    .s0_bid(s0_bid),
    .s0_bresp(s0_bresp),
    .s0_bvalid(s0_bvalid),
    .s0_bready(s0_bready),
    .s0_arid(s0_arid),
    .s0_araddr(s0_araddr),
    .s0_arlen(s0_arlen),
    .s0_arsize(s0_arsize),
    .s0_arburst(s0_arburst),
    .s0_arvalid(s0_arvalid),
    .s0_arready(s0_arready),
    .s0_rid(s0_rid),
    .s0_rdata(s0_rdata),
    .s0_rresp(s0_rresp),
    .s0_rlast(s0_rlast),
    .s0_rvalid(s0_rvalid),
    .s0_rready(s0_rready),
    .s1_awid(s1_awid),
    .s1_awaddr(s1_awaddr),
    .s1_awlen(s1_awlen),
    .s1_awsize(s1_awsize),
    .s1_awburst(s1_awburst),
    .s1_awvalid(s1_awvalid),
    .s1_awready(s1_awready),
    .s1_wdata(s1_wdata),
    .s1_wstrb(s1_wstrb),
    .s1_wlast(s1_wlast),
    .s1_wvalid(s1_wvalid),
    .s1_wready(s1_wready),
    .s1_bid(s1_bid),
    .s1_bresp(s1_bresp),
    .s1_bvalid(s1_bvalid),
    .s1_bready(s1_bready),
    .s1_arid(s1_arid),
    .s1_araddr(s1_araddr),
    .s1_arlen(s1_arlen),
    .s1_arsize(s1_arsize),
    .s1_arburst(s1_arburst),
    .s1_arvalid(s1_arvalid),
    .s1_arready(s1_arready),
    .s1_rid(s1_rid),
    .s1_rdata(s1_rdata),
    .s1_rresp(s1_rresp),
    .s1_rlast(s1_rlast),
    .s1_rvalid(s1_rvalid),
    .s1_rready(s1_rready),
    .lq_valid(lq_valid),
    .lq_ready(lq_ready),
    .lq_line(lq_line),
    .lq_tag(lq_tag),
    .lq_full(lq_full),
    .pc_valid(pc_valid),
    .pc_tag(pc_tag),
    .rr_valid(rr_valid),
    .rr_slot(rr_slot),
    .br_valid(br_valid),
    .br_slot(br_slot),
    .wd_req(wd_req),
    .wd_slot(wd_slot),
    .fr_valid(fr_valid),
    .fr_ready(fr_ready),
    .fr_tag(fr_tag),
    .fr_data(fr_data),
    .fr_resp(fr_resp),
    .fb_valid(fb_valid),
    .fb_tag(fb_tag),
    .ir_valid(ir_valid),
    .ir_rec(ir_rec),
    .ir_host(ir_host),
    .ir_drop(ir_drop),
    .ir_res_valid(ir_res_valid),
    .ir_res_rec(ir_res_rec),
    .ir_res_drop(ir_res_drop),
    .err_valid(err_valid),
    .err_rec(err_rec),
    .err_drop(err_drop),
    .ev_rd_lines(ev_rd_lines),
    .ev_wr_lines(ev_wr_lines),
    .port_idle(port_idle),
    .rd0_slot_free(u_rd0.slot_free_reg),
    .rd1_slot_free(u_rd1.slot_free_reg),
    .wr0_slot_free(u_wr0.slot_free_reg),
    .wr1_slot_free(u_wr1.slot_free_reg),
    .rd0_txn_valid(u_rd0.txn_valid_reg),
    .rd1_txn_valid(u_rd1.txn_valid_reg),
    .rd0_id_head(u_rd0.head_of_id),
    .rd1_id_head(u_rd1.head_of_id),
    .rd0_order_free(u_rd0.order_free_bit),
    .rd1_order_free(u_rd1.order_free_bit),
    .wr0_txn_valid(u_wr0.txn_valid_reg),
    .wr1_txn_valid(u_wr1.txn_valid_reg),
    .wr0_id_head(u_wr0.head_of_id),
    .wr1_id_head(u_wr1.head_of_id),
    .wr0_buffered(u_wr0.w_real),
    .wr1_buffered(u_wr1.w_real),
    .wr0_buffer_slot(u_wr0.w_slot),
    .wr1_buffer_slot(u_wr1.w_slot),
    .rd0_new_txn(u_rd0.new_txn),
    .rd1_new_txn(u_rd1.new_txn),
    .rd0_issue_txn(u_rd0.head_txn),
    .rd1_issue_txn(u_rd1.head_txn),
    .rd0_issue_slot(u_rd0.issue_slot),
    .rd1_issue_slot(u_rd1.issue_slot),
    .rd0_real(u_rd0.ar_real),
    .rd0_issue(u_rd0.issue),
    .rd1_issue(u_rd1.issue),
    .rd0_forward_starved(u_rd0.forward_starved),
    .rd1_forward_starved(u_rd1.forward_starved),
    .rd1_real(u_rd1.ar_real),
    .wr0_real(u_wr0.aw_real),
    .wr1_real(u_wr1.aw_real),
    .haz_rd_valid(u_haz.rd_valid_reg),
    .haz_wr_valid(u_haz.wr_valid_reg),
    .release_rd(release_rd),
    .release_wr(release_wr),
    .err_lane_valid(err_lane_valid),
    .err_lane_rec(err_lane_rec),
    .err_push(u_err.err_push),
    .err_push_count(u_err.err_push_count),
    .err_drop_count(u_err.err_drop_count),
    .err_count(u_err.err_count_reg),
    .err_free(u_err.err_free),
    .err_pop(u_err.err_pop)
);
`endif

// ----------------------------------------------------------------------------
// Far-first B pick of one write channel
// ----------------------------------------------------------------------------
module hic_port_wr_chk #(
    parameter integer TXNS = 32,
    parameter integer TXN_W = 5
) (
    input wire             clk,
    input wire             rst_n,
    input wire             far_next_valid_reg,
    input wire [TXN_W-1:0] far_next_txn_reg,
    input wire [ TXNS-1:0] txn_valid_reg,
    input wire [ TXNS-1:0] complete,
    input wire [ TXNS-1:0] eligible,
    input wire             b_open,
    input wire             b_load,
    input wire [TXN_W-1:0] pick_txn
);

  default clocking cb @(posedge clk);
  endclocking

  // The held burst finished its last line a cycle before, so it is live and
  // complete, and when it heads its ID list it is answered next.
  far_next_live :
  assert property (disable iff (!rst_n)
                   far_next_valid_reg |-> txn_valid_reg[far_next_txn_reg] &&
                   complete[far_next_txn_reg]);
  far_next_first :
  assert property (disable iff (!rst_n)
                   far_next_valid_reg && eligible[far_next_txn_reg] && b_open |->
                   b_load && (pick_txn == far_next_txn_reg));
  far_next_consumed :
  assert property (disable iff (!rst_n)
                   far_next_valid_reg && b_open |=> !far_next_valid_reg ||
                   ($past(far_next_txn_reg) != far_next_txn_reg));

endmodule

bind hic_port_wr hic_port_wr_chk #(
    .TXNS (SLOTS),
    .TXN_W($clog2(SLOTS))
) u_wr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .far_next_valid_reg(far_next_valid_reg),
    .far_next_txn_reg  (far_next_txn_reg),
    .txn_valid_reg     (txn_valid_reg),
    .complete          (complete),
    .eligible          (eligible),
    .b_open            (b_open),
    .b_load            (b_load),
    .pick_txn          (pick_txn)
);

// ----------------------------------------------------------------------------
// Completion lanes of one channel
// ----------------------------------------------------------------------------
module hic_port_cpl_chk #(
    parameter integer LANES = 5,
    parameter integer SLOT_W = 6
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [       LANES-1:0] lane_hit,
    input wire [LANES*SLOT_W-1:0] lane_slots
);

  default clocking cb @(posedge clk);
  endclocking

  // Lane data is merged by OR, which needs distinct slots in a cycle.
  for (genvar first = 0; first < LANES; first++) begin : g_first
    for (genvar second = first + 1; second < LANES; second++) begin : g_second
      lane_slot_distinct :
      assert property (disable iff (!rst_n)
                       !(lane_hit[first] && lane_hit[second] &&
                         lane_slots[first*SLOT_W+:SLOT_W] == lane_slots[second*SLOT_W+:SLOT_W]));
    end
  end

endmodule

bind hic_port_cpl hic_port_cpl_chk #(
    .LANES (LANES),
    .SLOT_W($clog2(SLOTS))
) u_cpl_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_hit  (lane_hit),
    .lane_slots(lane_slots)
);

// ----------------------------------------------------------------------------
// Read buffer output of one read channel
// ----------------------------------------------------------------------------
module hic_port_rbuf_chk (
    input wire clk,
    input wire rst_n,
    input wire read_valid,
    input wire read_room,
    input wire direct_valid,
    input wire direct_room,
    input wire mid_valid_reg,
    input wire mid_hold
);

  default clocking cb @(posedge clk);
  endclocking

  read_has_room :
  assert property (disable iff (!rst_n) read_valid |-> read_room);
  direct_has_room :
  assert property (disable iff (!rst_n) direct_valid |-> direct_room && !read_valid);
  // A held beat stays in the buffer output until the R register takes it.
  held_beat_kept :
  assert property (disable iff (!rst_n) mid_hold |=> mid_valid_reg);

endmodule

bind hic_port_rbuf hic_port_rbuf_chk u_rbuf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_valid   (read_valid),
    .read_room    (read_room),
    .direct_valid (direct_valid),
    .direct_room  (direct_room),
    .mid_valid_reg(mid_valid_reg),
    .mid_hold     (mid_hold)
);

// ----------------------------------------------------------------------------
// Response pick of one read channel
// ----------------------------------------------------------------------------
module hic_port_rd_chk #(
    parameter integer TXNS = 64,
    parameter integer TXN_W = 6
) (
    input wire             clk,
    input wire             rst_n,
    input wire             pick_valid_reg,
    input wire [TXN_W-1:0] pick_txn_reg,
    input wire             cur_active_reg,
    input wire [TXN_W-1:0] cur_txn_reg,
    input wire [ TXNS-1:0] txn_valid_reg,
    input wire [ TXNS-1:0] head_of_id,
    input wire [ TXNS-1:0] txn_split_reg,
    input wire [ TXNS-1:0] txn_long_reg,
    input wire [ TXNS-1:0] txn_error_reg,
    input wire [ TXNS-1:0] slot_first_reg,
    input wire [ TXNS-1:0] slot_ready_reg,
    input wire             ret_valid,
    input wire [TXN_W-1:0] ret_slot,
    input wire [TXN_W-1:0] ret_txn,
    input wire [ TXNS-1:0] start_hit,
    input wire             return_start,
    input wire [TXN_W-1:0] src_txn
);

  default clocking cb @(posedge clk);
  endclocking

  // A picked burst stays live until it is served, and it heads its ID unless
  // it is the next burst of the ID being served. It is never the burst being
  // served, and it is served only once it heads its ID.
  pick_live :
  assert property (disable iff (!rst_n)
                   pick_valid_reg |-> txn_valid_reg[pick_txn_reg] &&
                   (head_of_id[pick_txn_reg] || cur_active_reg));
  pick_served_at_head :
  assert property (disable iff (!rst_n)
                   pick_valid_reg && !cur_active_reg |-> head_of_id[pick_txn_reg]);
  pick_not_current :
  assert property (disable iff (!rst_n)
                   pick_valid_reg && cur_active_reg |-> pick_txn_reg != cur_txn_reg);

  // The start from the return lane compares the first slot of every burst.
  // It must agree with the burst found through the slot's own binding, and
  // a returning line never finds its slot with data already.
  wire lookup_start = ret_valid && !cur_active_reg && !pick_valid_reg &&
      slot_first_reg[ret_slot] && txn_valid_reg[ret_txn] && head_of_id[ret_txn] &&
      (txn_split_reg[ret_txn] || txn_long_reg[ret_txn]) && !txn_error_reg[ret_txn];

  return_slot_empty :
  assert property (disable iff (!rst_n) ret_valid |-> !slot_ready_reg[ret_slot]);
  return_start_by_slot :
  assert property (disable iff (!rst_n) return_start == lookup_start);
  return_start_one_burst :
  assert property (disable iff (!rst_n)
                   !cur_active_reg && !pick_valid_reg |-> $onehot0(start_hit));
  return_start_burst :
  assert property (disable iff (!rst_n) return_start |-> src_txn == ret_txn);

endmodule

bind hic_port_rd hic_port_rd_chk #(
    .TXNS (SLOTS),
    .TXN_W($clog2(SLOTS))
) u_rd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pick_valid_reg(pick_valid_reg),
    .pick_txn_reg  (pick_txn_reg),
    .cur_active_reg(cur_active_reg),
    .cur_txn_reg   (cur_txn_reg),
    .txn_valid_reg (txn_valid_reg),
    .head_of_id    (head_of_id),
    .txn_split_reg (txn_split_reg),
    .txn_long_reg  (txn_long_reg),
    .txn_error_reg (txn_error_reg),
    .slot_first_reg(slot_first_reg),
    .slot_ready_reg(slot_ready_reg),
    .ret_valid     (ret_valid),
    .ret_slot      (ret_slot),
    .ret_txn       (lane_txns[$clog2(SLOTS)-1:0]),
    .start_hit     (start_hit),
    .return_start  (return_start),
    .src_txn       (src_txn)
);
