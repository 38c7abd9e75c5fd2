// ============================================================================
// hic_arb_mig_tb.sv : migration class of the arbiter under demand load
// ============================================================================

`include "hic_defs.vh"

module hic_arb_mig_tb;

  localparam int Lanes = `HIC_MC_BANKS;
  localparam int LineW = `HIC_LINE_W;
  localparam int DataW = `HIC_DATA_W;
  localparam int StrbW = `HIC_STRB_W;
  localparam int Cycles = 30000;
  localparam int OrderCycles = 5000;
  localparam int MigWaitLimit = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #500 clk = !clk;

  int seed = 1;
  string test_name = "migration";
  bit issue_order = 1'b0;
  int latency = 40;
  int errors = 0;
  string first_error = "";
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("ERROR %0d: %s", cycle, message);
  endtask

  // ----------------------------------------------------------------------------
  // Arbiter
  // ----------------------------------------------------------------------------
  logic [Lanes-1:0] dq_valid;
  logic [Lanes-1:0] dq_write;
  logic [Lanes*LineW-1:0] dq_addr;
  logic [Lanes*`HIC_TAG_W-1:0] dq_tag;
  logic [Lanes-1:0] dq_ready;
  logic mr_valid = 1'b0;
  logic mr_ready;
  logic [LineW-1:0] mr_addr = '0;
  logic [`HIC_DSRC_W-1:0] mr_src = '0;
  logic mw_valid = 1'b0;
  logic mw_ready;
  logic [LineW-1:0] mw_addr = '0;
  logic [`HIC_DSRC_W-1:0] mw_src = '0;
  logic [DataW-1:0] mw_data = '0;
  logic mrr_valid;
  logic [`HIC_DSRC_W-1:0] mrr_src;
  logic [DataW-1:0] mrr_data;
  logic [1:0] mrr_resp;
  logic mbr_valid;
  logic [`HIC_DSRC_W-1:0] mbr_src;
  logic [1:0] mbr_resp;
  logic gr_valid = 1'b0;
  logic gr_ready;
  logic [LineW-1:0] gr_addr = '0;
  logic [`HIC_SLOT_W-1:0] gr_slot = '0;
  logic gw_valid = 1'b0;
  logic gw_ready;
  logic [LineW-1:0] gw_addr = '0;
  logic [`HIC_SLOT_W-1:0] gw_slot = '0;
  logic [DataW-1:0] gw_data = '0;
  logic [StrbW-1:0] gw_strb = '0;
  logic grr_valid;
  logic [`HIC_SLOT_W-1:0] grr_slot;
  logic [DataW-1:0] grr_data;
  logic [1:0] grr_resp;
  logic gbr_valid;
  logic [`HIC_SLOT_W-1:0] gbr_slot;
  logic [1:0] gbr_resp;
  logic [1:0] rr_valid;
  logic [2*`HIC_SLOT_W-1:0] rr_slot;
  logic [2*DataW-1:0] rr_data;
  logic [3:0] rr_resp;
  logic [1:0] br_valid;
  logic [2*`HIC_WSLOT_W-1:0] br_slot;
  logic [3:0] br_resp;
  logic [1:0] wd_req;
  logic [2*`HIC_WSLOT_W-1:0] wd_slot;
  logic [2*DataW-1:0] wd_data;
  logic [2*StrbW-1:0] wd_strb;

  // master port signals, index 0 and 1
  logic [`HIC_ID_W-1:0] awid[2];
  logic [`HIC_ADDR_W-1:0] awaddr[2];
  logic [3:0] awqos[2];
  logic awvalid[2];
  logic awready[2];
  logic [DataW-1:0] wdata[2];
  logic [StrbW-1:0] wstrb[2];
  logic wvalid[2];
  logic wready[2];
  logic [`HIC_ID_W-1:0] bid[2];
  logic [1:0] bresp[2];
  logic bvalid[2];
  logic bready[2];
  logic [`HIC_ID_W-1:0] arid[2];
  logic [`HIC_ADDR_W-1:0] araddr[2];
  logic [3:0] arqos[2];
  logic arvalid[2];
  logic arready[2];
  logic [`HIC_ID_W-1:0] rid[2];
  logic [DataW-1:0] rdata[2];
  logic [1:0] rresp[2];
  logic rvalid[2];
  logic rready[2];

  hic_arb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .dq_valid  (dq_valid),
      .dq_write  (dq_write),
      .dq_addr   (dq_addr),
      .dq_tag    (dq_tag),
      .dq_ready  (dq_ready),
      .mr_valid  (mr_valid),
      .mr_ready  (mr_ready),
      .mr_addr   (mr_addr),
      .mr_src    (mr_src),
      .mw_valid  (mw_valid),
      .mw_ready  (mw_ready),
      .mw_addr   (mw_addr),
      .mw_src    (mw_src),
      .mw_data   (mw_data),
      .mw_strb   ('1),
      .mrr_valid (mrr_valid),
      .mrr_src   (mrr_src),
      .mrr_data  (mrr_data),
      .mrr_resp  (mrr_resp),
      .mbr_valid (mbr_valid),
      .mbr_src   (mbr_src),
      .mbr_resp  (mbr_resp),
      .gr_valid  (gr_valid),
      .gr_ready  (gr_ready),
      .gr_addr   (gr_addr),
      .gr_slot   (gr_slot),
      .gw_valid  (gw_valid),
      .gw_ready  (gw_ready),
      .gw_addr   (gw_addr),
      .gw_slot   (gw_slot),
      .gw_data   (gw_data),
      .gw_strb   (gw_strb),
      .grr_valid (grr_valid),
      .grr_slot  (grr_slot),
      .grr_data  (grr_data),
      .grr_resp  (grr_resp),
      .gbr_valid (gbr_valid),
      .gbr_slot  (gbr_slot),
      .gbr_resp  (gbr_resp),
      .rr_valid  (rr_valid),
      .rr_slot   (rr_slot),
      .rr_data   (rr_data),
      .rr_resp   (rr_resp),
      .br_valid  (br_valid),
      .br_slot   (br_slot),
      .br_resp   (br_resp),
      .wd_req    (wd_req),
      .wd_slot   (wd_slot),
      .wd_data   (wd_data),
      .wd_strb   (wd_strb),
      .m0_awid   (awid[0]),
      .m0_awaddr (awaddr[0]),
      .m0_awlen  (),
      .m0_awsize (),
      .m0_awburst(),
      .m0_awlock (),
      .m0_awcache(),
      .m0_awprot (),
      .m0_awqos  (awqos[0]),
      .m0_awvalid(awvalid[0]),
      .m0_awready(awready[0]),
      .m0_wdata  (wdata[0]),
      .m0_wstrb  (wstrb[0]),
      .m0_wlast  (),
      .m0_wvalid (wvalid[0]),
      .m0_wready (wready[0]),
      .m0_bid    (bid[0]),
      .m0_bresp  (bresp[0]),
      .m0_bvalid (bvalid[0]),
      .m0_bready (bready[0]),
      .m0_arid   (arid[0]),
      .m0_araddr (araddr[0]),
      .m0_arlen  (),
      .m0_arsize (),
      .m0_arburst(),
      .m0_arlock (),
      .m0_arcache(),
      .m0_arprot (),
      .m0_arqos  (arqos[0]),
      .m0_arvalid(arvalid[0]),
      .m0_arready(arready[0]),
      .m0_rid    (rid[0]),
      .m0_rdata  (rdata[0]),
      .m0_rresp  (rresp[0]),
      .m0_rlast  (1'b1),
      .m0_rvalid (rvalid[0]),
      .m0_rready (rready[0]),
      .m1_awid   (awid[1]),
      .m1_awaddr (awaddr[1]),
      .m1_awlen  (),
      .m1_awsize (),
      .m1_awburst(),
      .m1_awlock (),
      .m1_awcache(),
      .m1_awprot (),
      .m1_awqos  (awqos[1]),
      .m1_awvalid(awvalid[1]),
      .m1_awready(awready[1]),
      .m1_wdata  (wdata[1]),
      .m1_wstrb  (wstrb[1]),
      .m1_wlast  (),
      .m1_wvalid (wvalid[1]),
      .m1_wready (wready[1]),
      .m1_bid    (bid[1]),
      .m1_bresp  (bresp[1]),
      .m1_bvalid (bvalid[1]),
      .m1_bready (bready[1]),
      .m1_arid   (arid[1]),
      .m1_araddr (araddr[1]),
      .m1_arlen  (),
      .m1_arsize (),
      .m1_arburst(),
      .m1_arlock (),
      .m1_arcache(),
      .m1_arprot (),
      .m1_arqos  (arqos[1]),
      .m1_arvalid(arvalid[1]),
      .m1_arready(arready[1]),
      .m1_rid    (rid[1]),
      .m1_rdata  (rdata[1]),
      .m1_rresp  (rresp[1]),
      .m1_rlast  (1'b1),
      .m1_rvalid (rvalid[1]),
      .m1_rready (rready[1])
  );

  // ----------------------------------------------------------------------------
  // DRAM model per master port
  // ----------------------------------------------------------------------------
  // Addresses are accepted every cycle, W beats are paired with AW in order,
  // and responses return after a fixed latency in issue order.
  typedef struct {
    longint due;
    logic [`HIC_ID_W-1:0] id;
    longint line;
  } pending_t;

  logic [DataW-1:0] memory[longint];
  pending_t reads[2][$];
  pending_t writes[2][$];
  pending_t aw_waiting[2][$];

  function automatic logic [DataW-1:0] line_value(input longint line);
    if (memory.exists(line)) return memory[line];
    return {DataW / 64{64'(line) * 64'h9E37_79B9_7F4A_7C15}};
  endfunction

  // Data of demand and metadata writes, kept per write buffer slot and per
  // source while the write is in flight, and checked at the W handshake.
  // Migration write data is checked through the DRAM image at its response.
  logic [DataW-1:0] host_line[2][32];
  logic [DataW-1:0] meta_line[64];
  int w_checked = 0;

  task automatic check_w_data(input logic [`HIC_ID_W-1:0] id, input logic [DataW-1:0] data);
    if (!id[7]) begin
      if (data != host_line[id[6]][id[4:0]]) begin
        fail($sformatf("W data of host %0d write slot %0d", id[6], id[4:0]));
      end
      w_checked++;
    end else if (id[7:6] == `HIC_DID_META) begin
      if (data != meta_line[id[5:0]]) fail($sformatf("W data of metadata source %0d", id[5:0]));
      w_checked++;
    end
  endtask

  for (genvar port = 0; port < 2; port++) begin : g_dram
    assign arready[port] = rst_n;
    assign awready[port] = rst_n;
    assign wready[port]  = rst_n;
    assign rvalid[port]  = rst_n && reads[port].size() != 0 && reads[port][0].due <= cycle;
    assign rid[port]     = (reads[port].size() != 0) ? reads[port][0].id : '0;
    assign rdata[port]   = (reads[port].size() != 0) ? line_value(reads[port][0].line) : '0;
    assign rresp[port]   = `HIC_RESP_OKAY;
    assign bvalid[port]  = rst_n && writes[port].size() != 0 && writes[port][0].due <= cycle;
    assign bid[port]     = (writes[port].size() != 0) ? writes[port][0].id : '0;
    assign bresp[port]   = `HIC_RESP_OKAY;

    always @(posedge clk) begin
      pending_t entry;
      if (!rst_n) begin
        reads[port].delete();
        writes[port].delete();
        aw_waiting[port].delete();
      end else begin
        if (rvalid[port] && rready[port]) void'(reads[port].pop_front());
        if (bvalid[port] && bready[port]) void'(writes[port].pop_front());
        if (arvalid[port] && arready[port]) begin
          entry.due  = cycle + latency;
          entry.id   = arid[port];
          entry.line = longint'(araddr[port] >> 6);
          reads[port].push_back(entry);
          if (arid[port][7:6] == `HIC_DID_MIG && arqos[port] != 4'h4) fail("migration AR QOS");
        end
        if (awvalid[port] && awready[port]) begin
          entry.due  = cycle + latency;
          entry.id   = awid[port];
          entry.line = longint'(awaddr[port] >> 6);
          aw_waiting[port].push_back(entry);
          if (awid[port][7:6] == `HIC_DID_MIG && awqos[port] != 4'h4) fail("migration AW QOS");
        end
        if (wvalid[port] && wready[port]) begin
          logic [DataW-1:0] value;
          if (aw_waiting[port].size() == 0) begin
            fail("W beat before its AW");
          end else begin
            entry = aw_waiting[port].pop_front();
            check_w_data(entry.id, wdata[port]);
            value = line_value(entry.line);
            for (int byte_index = 0; byte_index < StrbW; byte_index++) begin
              if (wstrb[port][byte_index]) value[byte_index*8+:8] = wdata[port][byte_index*8+:8];
            end
            memory[entry.line] = value;
            entry.due = cycle + latency;
            writes[port].push_back(entry);
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Demand load on every lane
  // ----------------------------------------------------------------------------
  // Reads and writes go to lines below 1M, migration lines lie above it. In
  // the issue_order test every demand line hashes to master port 0 (line
  // bits 0 and 6 equal), so no lane waits on port 1 and demand on port 0
  // never runs dry.
  function automatic logic [LineW-1:0] demand_line();
    logic [LineW-1:0] line = LineW'($urandom_range(1_000_000));
    if (issue_order) line[0] = line[6];
    return line;
  endfunction

  bit rd_busy[2][64];
  bit wr_busy[2][32];
  int demand_lines = 0;

  // write buffer of hic_port, read one cycle after the request
  always @(posedge clk) begin
    for (int host = 0; host < 2; host++) begin
      if (wd_req[host]) begin
        wd_data[host*DataW+:DataW] <= host_line[host][wd_slot[host*`HIC_WSLOT_W+:`HIC_WSLOT_W]];
      end
    end
  end

  assign wd_strb = '1;

  always @(posedge clk) begin
    if (!rst_n) begin
      dq_valid <= '0;
      foreach (rd_busy[port, slot]) rd_busy[port][slot] = 1'b0;
      foreach (wr_busy[port, slot]) wr_busy[port][slot] = 1'b0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (rr_valid[port]) begin
          rd_busy[port][rr_slot[port*`HIC_SLOT_W+:`HIC_SLOT_W]] = 1'b0;
          demand_lines++;
        end
        if (br_valid[port]) begin
          wr_busy[port][br_slot[port*`HIC_WSLOT_W+:`HIC_WSLOT_W]] = 1'b0;
          demand_lines++;
        end
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic int port = lane / 2;
        automatic bit write = lane[0];
        automatic int slot = write ? $urandom_range(31) : $urandom_range(63);
        dq_valid[lane] <= 1'b0;
        if (dq_ready[lane] && (write ? !wr_busy[port][slot] : !rd_busy[port][slot])) begin
          if (write) begin
            wr_busy[port][slot]   = 1'b1;
            host_line[port][slot] = {DataW / 32{$urandom()}};
          end else begin
            rd_busy[port][slot] = 1'b1;
          end
          dq_valid[lane] <= 1'b1;
          dq_write[lane] <= write;
          dq_addr[lane*LineW+:LineW] <= demand_line();
          dq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] <= {port[0], write, 6'(slot)};
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Migration traffic and its checks
  // ----------------------------------------------------------------------------
  // Each slot has at most one transaction in flight. A read of a line that a
  // migration wrote must return the written data, so the class path is
  // checked end to end.
  longint slot_issue[64];
  bit slot_read[64];
  longint slot_line[64];
  bit slot_busy[64];
  logic [DataW-1:0] written[longint];
  int mig_reads = 0;
  int mig_writes = 0;
  longint mig_wait_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      gr_valid <= 1'b0;
      gw_valid <= 1'b0;
      foreach (slot_busy[slot]) slot_busy[slot] = 1'b0;
    end else begin
      if (grr_valid) begin
        if (!slot_busy[grr_slot] || !slot_read[grr_slot]) fail($sformatf("read return on slot %0d", grr_slot));
        if (grr_data != line_value(slot_line[grr_slot])) fail($sformatf("read data of slot %0d", grr_slot));
        if (cycle - slot_issue[grr_slot] > mig_wait_max) mig_wait_max = cycle - slot_issue[grr_slot];
        slot_busy[grr_slot] = 1'b0;
        mig_reads++;
      end
      if (gbr_valid) begin
        if (!slot_busy[gbr_slot] || slot_read[gbr_slot]) fail($sformatf("write return on slot %0d", gbr_slot));
        if (line_value(slot_line[gbr_slot]) != written[slot_line[gbr_slot]]) begin
          fail($sformatf("write data of slot %0d", gbr_slot));
        end
        if (cycle - slot_issue[gbr_slot] > mig_wait_max) mig_wait_max = cycle - slot_issue[gbr_slot];
        slot_busy[gbr_slot] = 1'b0;
        mig_writes++;
      end
      if (gr_valid && gr_ready) gr_valid <= 1'b0;
      if (gw_valid && gw_ready) gw_valid <= 1'b0;
      if ((!gr_valid || gr_ready) && (issue_order || $urandom_range(3) == 0)) begin
        automatic int slot = $urandom_range(63);
        if (!slot_busy[slot]) begin
          automatic longint line = 2_000_000 + $urandom_range(63);
          slot_busy[slot] = 1'b1;
          slot_read[slot] = 1'b1;
          slot_line[slot] = line;
          slot_issue[slot] = cycle;
          gr_valid <= 1'b1;
          gr_addr <= LineW'(line);
          gr_slot <= 6'(slot);
        end
      end
      if ((!gw_valid || gw_ready) && (issue_order || $urandom_range(3) == 0)) begin
        automatic int slot = $urandom_range(63);
        automatic longint line = 3_000_000 + slot;
        if (!slot_busy[slot]) begin
          automatic logic [DataW-1:0] value = {DataW / 32{$urandom()}};
          slot_busy[slot] = 1'b1;
          slot_read[slot] = 1'b0;
          slot_line[slot] = line;
          slot_issue[slot] = cycle;
          written[line] = value;
          gw_valid <= 1'b1;
          gw_addr <= LineW'(line);
          gw_slot <= 6'(slot);
          gw_data <= value;
          gw_strb <= '1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Metadata traffic and issue order
  // ----------------------------------------------------------------------------
  // The issue_order test offers metadata and migration requests every cycle
  // beside the saturating demand load, with a short DRAM latency so credits
  // never run out. Once the demand queues have filled, demand always waits
  // on the AR channel of master port 0, so there metadata may win only the
  // position it owns and migration its own, two issues apart in every four.
  // Migration may also win the metadata position in a cycle without a
  // metadata request, which the arbiter checker judges. Demand writes wait
  // for their data, so the AW channel has gaps and is not checked.
  bit meta_rd_busy[64];
  bit meta_wr_busy[64];
  longint meta_rd_line[64];
  int meta_reads = 0;
  int meta_writes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mr_valid <= 1'b0;
      mw_valid <= 1'b0;
      foreach (meta_rd_busy[source]) meta_rd_busy[source] = 1'b0;
      foreach (meta_wr_busy[source]) meta_wr_busy[source] = 1'b0;
    end else if (issue_order) begin
      if (mrr_valid) begin
        if (!meta_rd_busy[mrr_src]) fail($sformatf("metadata read return on source %0d", mrr_src));
        else if (mrr_data != line_value(meta_rd_line[mrr_src]))
          fail($sformatf("metadata read data of source %0d", mrr_src));
        meta_rd_busy[mrr_src] = 1'b0;
        meta_reads++;
      end
      if (mbr_valid) begin
        if (!meta_wr_busy[mbr_src]) fail($sformatf("metadata write return on source %0d", mbr_src));
        meta_wr_busy[mbr_src] = 1'b0;
        meta_writes++;
      end
      if (mr_valid && mr_ready) mr_valid <= 1'b0;
      if (mw_valid && mw_ready) mw_valid <= 1'b0;
      if (!mr_valid || mr_ready) begin
        automatic int source = $urandom_range(63);
        if (!meta_rd_busy[source]) begin
          automatic longint line = 4_000_000 + $urandom_range(4095);
          meta_rd_busy[source] = 1'b1;
          meta_rd_line[source] = line;
          mr_valid <= 1'b1;
          mr_addr <= LineW'(line);
          mr_src <= 6'(source);
        end
      end
      if (!mw_valid || mw_ready) begin
        automatic int source = $urandom_range(63);
        if (!meta_wr_busy[source]) begin
          meta_wr_busy[source] = 1'b1;
          meta_line[source] = {DataW / 32{$urandom()}};
          mw_valid <= 1'b1;
          mw_data <= meta_line[source];
          mw_addr <= LineW'(5_000_000 + source);
          mw_src <= 6'(source);
        end
      end
    end
  end

  // AR channel of master port 0: handshakes since reset, and the position
  // modulo four of the first metadata and migration issues after the queues
  // have filled, -1 until seen.
  localparam int FillCycles = 200;
  int issues;
  int meta_issues;
  int mig_issues;
  int mig_in_meta;
  int meta_phase;
  int mig_phase;
  bit apart_failed;

  task automatic issue_seen(logic [`HIC_ID_W-1:0] id);
    int phase = issues % 4;
    issues++;
    if (cycle < FillCycles) return;
    if (id[7:6] == `HIC_DID_META) begin
      meta_issues++;
      if (meta_phase < 0) meta_phase = phase;
      else if (phase != meta_phase)
        fail($sformatf("metadata issue %0d at position %0d, earlier ones at %0d", issues - 1,
                       phase, meta_phase));
    end else if (id[7:6] == `HIC_DID_MIG && meta_phase >= 0) begin
      mig_issues++;
      if (phase == meta_phase) mig_in_meta++;
      else if (mig_phase < 0) mig_phase = phase;
      else if (phase != mig_phase)
        fail($sformatf("migration issue %0d at position %0d, earlier ones at %0d", issues - 1,
                       phase, mig_phase));
    end
    if (!apart_failed && meta_phase >= 0 && mig_phase >= 0 && (meta_phase + 4 - mig_phase) % 4 != 2) begin
      fail($sformatf("metadata at position %0d and migration at %0d of four", meta_phase,
                     mig_phase));
      apart_failed = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      issues = 0;
      meta_issues = 0;
      mig_issues = 0;
      mig_in_meta = 0;
      meta_phase = -1;
      mig_phase = -1;
      apart_failed = 1'b0;
    end else if (issue_order && arvalid[0] && arready[0]) begin
      issue_seen(arid[0]);
    end
  end

  always @(posedge clk) cycle++;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    if (test_name == "issue_order") begin
      issue_order = 1'b1;
      latency = 3;
    end else if (test_name != "migration") begin
      fail($sformatf("unknown test %s", test_name));
    end
    dq_valid = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (issue_order ? OrderCycles : Cycles) @(posedge clk);
    if (w_checked < 100) fail($sformatf("only %0d W beats checked", w_checked));
    if (mig_reads < 100 || mig_writes < 100) begin
      fail($sformatf("only %0d migration reads and %0d writes completed", mig_reads, mig_writes));
    end
    if (issue_order) begin
      if (meta_issues < 100 || mig_issues < 100)
        fail($sformatf("only %0d metadata and %0d migration issues of %0d on m0 AR", meta_issues,
                       mig_issues, issues));
      if (meta_reads < 100 || meta_writes < 100)
        fail($sformatf("only %0d metadata reads and %0d writes completed", meta_reads, meta_writes));
      $display("MEASURE arb issue_order ar_issues=%0d metadata=%0d migration=%0d at_metadata=%0d",
               issues, meta_issues, mig_issues, mig_in_meta);
    end else begin
      if (mig_wait_max > MigWaitLimit)
        fail($sformatf("a migration access waited %0d cycles", mig_wait_max));
      $display("MEASURE arb migration reads=%0d writes=%0d wait_max=%0d demand_lines_per_cycle=%0.2f",
               mig_reads, mig_writes, mig_wait_max, real'(demand_lines) / Cycles);
    end
    if (errors == 0) $display("PASS arb %s seed=%0d", test_name, seed);
    else $display("FAIL arb %s seed=%0d %0d errors, first: %s", test_name, seed, errors, first_error);
    $finish;
  end

endmodule
