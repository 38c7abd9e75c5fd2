// ============================================================================
// hic_far_tb_top.sv : far master unit testbench with a far memory model
// ============================================================================

`include "hic_defs.vh"

module hic_far_tb_top;

  localparam int DataW = `HIC_DATA_W;
  localparam int StrbW = `HIC_STRB_W;
  localparam int HalfW = `HIC_FAR_DATA_W;
  localparam int Lines = 12;
  localparam int Entries = 32;
  localparam int Timeout = 200000;

  // Demand read tags never have bit 6 set, so the migration lines of the
  // merge carry it.
  localparam logic [7:0] MigTag = 8'h40;

  bit clk = 1'b0;
  bit rst_n = 1'b0;
  always #500 clk = !clk;

  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  // ----------------------------------------------------------------------------
  // Test knobs
  // ----------------------------------------------------------------------------
  int requests = 2000;
  int error_pct = 0;
  int ready_pct = 70;
  // runs of cycles in which the copier takes no far write response
  int fqb_stall_len = 0;
  int fqb_stall_left = 0;
  int max_latency = 40;
  int reset_at = -1;

  // ----------------------------------------------------------------------------
  // Design ports
  // ----------------------------------------------------------------------------
  logic fh_valid = 0, fh_ready, fh_write = 0;
  logic [33:0] fh_addr = 0, fh_line = 0;
  logic [7:0] fh_tag = 0;
  logic fw_req, fw_port;
  logic [4:0] fw_slot;
  logic [1:0] fw_busy;
  logic [1:0] arb_wd_req = 0;
  logic [9:0] arb_wd_slot = 0;
  logic [1:0] wd_req;
  logic [9:0] wd_slot;
  logic [2*DataW-1:0] wd_data = '0;
  logic [2*StrbW-1:0] wd_strb = '0;
  logic far_fr_valid, far_fr_ready;
  logic [7:0] far_fr_tag;
  logic [DataW-1:0] far_fr_data;
  logic [1:0] far_fr_resp;
  logic mig_fr_valid = 0, mig_fr_ready;
  logic [7:0] mig_fr_tag = 0;
  logic [DataW-1:0] mig_fr_data = '0;
  logic [1:0] mig_fr_resp = 0;
  logic fr_valid, fr_ready = 0;
  logic [7:0] fr_tag;
  logic [DataW-1:0] fr_data;
  logic [1:0] fr_resp;
  logic fb_valid;
  logic [7:0] fb_tag;
  logic [1:0] fb_resp;
  logic fq_valid = 0, fq_ready, fq_write = 0;
  logic [33:0] fq_addr = 0;
  logic [5:0] fq_slot = 0;
  logic [DataW-1:0] fq_data = '0;
  logic fqr_valid, fqr_ready = 0;
  logic [5:0] fqr_slot;
  logic [DataW-1:0] fqr_data;
  logic [1:0] fqr_resp;
  logic fqb_valid, fqb_ready = 0;
  logic [5:0] fqb_slot;
  logic [1:0] fqb_resp;
  logic [27:0] cfg_far_base = 28'h4_0000;
  logic far_idle;
  logic err_valid;
  logic [`HIC_ERR_W-1:0] err_rec;
  logic [2:0] err_drop;

  logic [7:0] m_far_awid, m_far_arid, m_far_bid = 0, m_far_rid = 0;
  logic [39:0] m_far_awaddr, m_far_araddr;
  logic [7:0] m_far_awlen, m_far_arlen;
  logic [2:0] m_far_awsize, m_far_arsize, m_far_awprot, m_far_arprot;
  logic [1:0] m_far_awburst, m_far_arburst, m_far_bresp = 0, m_far_rresp = 0;
  logic m_far_awlock, m_far_arlock;
  logic [3:0] m_far_awcache, m_far_arcache, m_far_awqos, m_far_arqos;
  logic m_far_awvalid, m_far_awready = 0, m_far_wvalid, m_far_wready = 0, m_far_wlast;
  logic [HalfW-1:0] m_far_wdata, m_far_rdata = '0;
  logic [31:0] m_far_wstrb;
  logic m_far_bvalid = 0, m_far_bready, m_far_arvalid, m_far_arready = 0;
  logic m_far_rvalid = 0, m_far_rready, m_far_rlast = 0;

  hic_far #(
      .ENTRIES(Entries)
  ) u_far (
      .clk          (clk),
      .rst_n        (rst_n),
      .fh_valid     (fh_valid),
      .fh_ready     (fh_ready),
      .fh_write     (fh_write),
      .fh_addr      (fh_addr),
      .fh_line      (fh_line),
      .fh_tag       (fh_tag),
      .fw_req       (fw_req),
      .fw_port      (fw_port),
      .fw_slot      (fw_slot),
      .fw_busy      (fw_busy),
      .wd_data      (wd_data),
      .wd_strb      (wd_strb),
      .fr_valid     (far_fr_valid),
      .fr_ready     (far_fr_ready),
      .fr_tag       (far_fr_tag),
      .fr_data      (far_fr_data),
      .fr_resp      (far_fr_resp),
      .fb_valid     (fb_valid),
      .fb_tag       (fb_tag),
      .fb_resp      (fb_resp),
      .fq_valid     (fq_valid),
      .fq_ready     (fq_ready),
      .fq_write     (fq_write),
      .fq_addr      (fq_addr),
      .fq_slot      (fq_slot),
      .fq_data      (fq_data),
      .fqr_valid    (fqr_valid),
      .fqr_ready    (fqr_ready),
      .fqr_slot     (fqr_slot),
      .fqr_data     (fqr_data),
      .fqr_resp     (fqr_resp),
      .fqb_valid    (fqb_valid),
      .fqb_ready    (fqb_ready),
      .fqb_slot     (fqb_slot),
      .fqb_resp     (fqb_resp),
      .cfg_far_base (cfg_far_base),
      .far_idle     (far_idle),
      .err_valid    (err_valid),
      .err_rec      (err_rec),
      .err_drop     (err_drop),
      .m_far_awid   (m_far_awid),
      .m_far_awaddr (m_far_awaddr),
      .m_far_awlen  (m_far_awlen),
      .m_far_awsize (m_far_awsize),
      .m_far_awburst(m_far_awburst),
      .m_far_awlock (m_far_awlock),
      .m_far_awcache(m_far_awcache),
      .m_far_awprot (m_far_awprot),
      .m_far_awqos  (m_far_awqos),
      .m_far_awvalid(m_far_awvalid),
      .m_far_awready(m_far_awready),
      .m_far_wdata  (m_far_wdata),
      .m_far_wstrb  (m_far_wstrb),
      .m_far_wlast  (m_far_wlast),
      .m_far_wvalid (m_far_wvalid),
      .m_far_wready (m_far_wready),
      .m_far_bid    (m_far_bid),
      .m_far_bresp  (m_far_bresp),
      .m_far_bvalid (m_far_bvalid),
      .m_far_bready (m_far_bready),
      .m_far_arid   (m_far_arid),
      .m_far_araddr (m_far_araddr),
      .m_far_arlen  (m_far_arlen),
      .m_far_arsize (m_far_arsize),
      .m_far_arburst(m_far_arburst),
      .m_far_arlock (m_far_arlock),
      .m_far_arcache(m_far_arcache),
      .m_far_arprot (m_far_arprot),
      .m_far_arqos  (m_far_arqos),
      .m_far_arvalid(m_far_arvalid),
      .m_far_arready(m_far_arready),
      .m_far_rid    (m_far_rid),
      .m_far_rdata  (m_far_rdata),
      .m_far_rresp  (m_far_rresp),
      .m_far_rlast  (m_far_rlast),
      .m_far_rvalid (m_far_rvalid),
      .m_far_rready (m_far_rready)
  );

  hic_far_wd u_wd (
      .arb_wd_req (arb_wd_req),
      .arb_wd_slot(arb_wd_slot),
      .far_wd_req (fw_req),
      .far_wd_port(fw_port),
      .far_wd_slot(fw_slot),
      .far_wd_busy(fw_busy),
      .wd_req     (wd_req),
      .wd_slot    (wd_slot)
  );

  hic_far_fr u_fr (
      .clk         (clk),
      .rst_n       (rst_n),
      .mig_fr_valid(mig_fr_valid),
      .mig_fr_ready(mig_fr_ready),
      .mig_fr_tag  (mig_fr_tag),
      .mig_fr_data (mig_fr_data),
      .mig_fr_resp (mig_fr_resp),
      .far_fr_valid(far_fr_valid),
      .far_fr_ready(far_fr_ready),
      .far_fr_tag  (far_fr_tag),
      .far_fr_data (far_fr_data),
      .far_fr_resp (far_fr_resp),
      .fr_valid    (fr_valid),
      .fr_ready    (fr_ready),
      .fr_tag      (fr_tag),
      .fr_data     (fr_data),
      .fr_resp     (fr_resp)
  );

  // ----------------------------------------------------------------------------
  // Reference state
  // ----------------------------------------------------------------------------
  // A request to a line may meet a write to that line in flight, and the
  // order between them is free, so a read accepts every value that line could
  // hold over the read's lifetime.
  typedef logic [DataW-1:0] line_t;
  typedef line_t line_set_t[$];

  line_t memory_ref[Lines];
  bit write_pending[Lines];
  line_t write_value[Lines];

  // far memory model contents, by far line
  line_t far_memory[Lines];

  // outstanding requests
  typedef struct {
    bit        live;
    bit        write;
    int        line;
    longint    host_line;
    line_set_t allowed;
    bit        expect_error;
  } request_t;

  request_t demand_read[2][64];
  request_t demand_write[2][32];
  request_t mig_req[64];
  line_t write_buffer[2][32];
  logic [StrbW-1:0] write_strobes[2][32];
  int outstanding = 0;
  int issued = 0;
  int completed = 0;
  int errors_expected = 0;
  int records_seen = 0;
  int records_dropped = 0;
  int mig_fr_sent = 0;
  int mig_fr_seen = 0;

  // error records seen minus expected, by code, port and address
  int records[string];

  function automatic string record_key(logic [7:0] code, logic port, logic [7:0] tag,
                                       logic [39:0] address);
    return $sformatf("%02x/%0d/%02x/%010x", code, port, tag, address);
  endfunction

  // lines whose far accesses answer SLVERR in this test
  bit bad_line[Lines];

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < DataW / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic line_t merge(line_t old_value, line_t new_value, logic [StrbW-1:0] strobes);
    line_t result = old_value;
    for (int byte_index = 0; byte_index < StrbW; byte_index++) begin
      if (strobes[byte_index]) result[byte_index*8+:8] = new_value[byte_index*8+:8];
    end
    return result;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Open requests of one line see a write issued while they wait
  task automatic widen_reads(int line, line_t value);
    for (int port = 0; port < 2; port++) begin
      for (int slot = 0; slot < 64; slot++) begin
        if (demand_read[port][slot].live && demand_read[port][slot].line == line)
          demand_read[port][slot].allowed.push_back(value);
      end
    end
    for (int slot = 0; slot < 64; slot++) begin
      if (mig_req[slot].live && !mig_req[slot].write && mig_req[slot].line == line)
        mig_req[slot].allowed.push_back(value);
    end
  endtask

  function automatic line_set_t read_allowed(int line);
    line_set_t allowed;
    allowed.push_back(memory_ref[line]);
    if (write_pending[line]) allowed.push_back(write_value[line]);
    return allowed;
  endfunction

  function automatic bit in_set(line_set_t allowed, line_t value);
    foreach (allowed[index]) if (allowed[index] == value) return 1'b1;
    return 1'b0;
  endfunction

  // ----------------------------------------------------------------------------
  // Request sources
  // ----------------------------------------------------------------------------
  function automatic int free_read_slot(int port);
    int start = $urandom_range(0, 63);
    for (int step = 0; step < 64; step++) begin
      int slot = (start + step) % 64;
      if (!demand_read[port][slot].live) return slot;
    end
    return -1;
  endfunction

  function automatic int free_write_slot(int port);
    int start = $urandom_range(0, 31);
    for (int step = 0; step < 32; step++) begin
      int slot = (start + step) % 32;
      if (!demand_write[port][slot].live) return slot;
    end
    return -1;
  endfunction

  function automatic int free_mig_slot();
    int start = $urandom_range(0, 63);
    for (int step = 0; step < 64; step++) begin
      int slot = (start + step) % 64;
      if (!mig_req[slot].live) return slot;
    end
    return -1;
  endfunction

  // Draw the next demand request. A write is drawn only for a line without a
  // write in flight, because no two writes to one line reach the far port
  // together.
  task automatic draw_demand();
    int line = $urandom_range(0, Lines - 1);
    int port = $urandom_range(0, 1);
    bit write = ($urandom_range(0, 99) < 40) && !write_pending[line];
    int slot = write ? free_write_slot(port) : free_read_slot(port);
    request_t request;
    if (slot < 0 || issued >= requests) begin
      fh_valid <= 1'b0;
      return;
    end
    request.live = 1'b1;
    request.write = write;
    request.line = line;
    request.host_line = {$urandom, $urandom} & 64'h3_FFFF_FFFF;
    request.expect_error = bad_line[line];
    if (write) begin
      line_t data = random_line();
      logic [StrbW-1:0] strobes = ($urandom_range(
          0, 1
      ) != 0) ? {StrbW{1'b1}} : {$urandom, $urandom};
      write_buffer[port][slot] = data;
      write_strobes[port][slot] = strobes;
      write_pending[line] = 1'b1;
      write_value[line] = merge(memory_ref[line], data, strobes);
      widen_reads(line, write_value[line]);
      demand_write[port][slot] = request;
      fh_tag <= {port[0], 1'b1, 1'b0, slot[4:0]};
    end else begin
      request.allowed = read_allowed(line);
      demand_read[port][slot] = request;
      fh_tag <= {port[0], 1'b0, slot[5:0]};
    end
    issued++;
    outstanding++;
    fh_valid <= 1'b1;
    fh_write <= write;
    fh_addr  <= 34'(line);
    fh_line  <= request.host_line[33:0];
  endtask

  task automatic draw_mig();
    int line = $urandom_range(0, Lines - 1);
    bit write = ($urandom_range(0, 99) < 40) && !write_pending[line];
    int slot = free_mig_slot();
    request_t request;
    if (slot < 0 || issued >= requests) begin
      fq_valid <= 1'b0;
      return;
    end
    request.live = 1'b1;
    request.write = write;
    request.line = line;
    request.expect_error = bad_line[line];
    if (write) begin
      line_t data = random_line();
      write_pending[line] = 1'b1;
      write_value[line]   = data;
      widen_reads(line, data);
      fq_data <= data;
    end else begin
      request.allowed = read_allowed(line);
    end
    mig_req[slot] = request;
    issued++;
    outstanding++;
    fq_valid <= 1'b1;
    fq_write <= write;
    fq_addr  <= 34'(line);
    fq_slot  <= slot[5:0];
  endtask

  // ----------------------------------------------------------------------------
  // Far memory model
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [7:0] id;
    int         line;
    longint     due;
    int         beat;
    bit         error;
  } far_txn_t;

  far_txn_t reads_waiting[$];
  far_txn_t writes_open[$];
  far_txn_t writes_done[$];
  int r_current = -1;
  int b_current = -1;
  line_t w_collect;
  logic [StrbW-1:0] w_strobes;
  line_t w_lines[$];
  logic [StrbW-1:0] w_line_strobes[$];
  int w_beats = 0;

  function automatic int far_line(logic [39:0] address);
    longint offset = longint'(address[39:6]) - longint'({cfg_far_base, 6'd0});
    if (address[5:0] != 0 || offset < 0 || offset >= Lines) return -1;
    return int'(offset);
  endfunction

  // ----------------------------------------------------------------------------
  // Cycle loop
  // ----------------------------------------------------------------------------
  logic fetch_valid_q = 1'b0;

  task automatic model_reset();
    reads_waiting.delete();
    writes_open.delete();
    writes_done.delete();
    w_lines.delete();
    w_line_strobes.delete();
    r_current = -1;
    b_current = -1;
    w_beats   = 0;
    m_far_rvalid <= 1'b0;
    m_far_bvalid <= 1'b0;
    fh_valid <= 1'b0;
    fq_valid <= 1'b0;
    mig_fr_valid <= 1'b0;
    for (int line = 0; line < Lines; line++) begin
      // a write in flight at reset may or may not have landed
      memory_ref[line] = far_memory[line];
      write_pending[line] = 1'b0;
    end
    for (int port = 0; port < 2; port++) begin
      foreach (demand_read[port][slot]) demand_read[port][slot].live = 1'b0;
      foreach (demand_write[port][slot]) demand_write[port][slot].live = 1'b0;
    end
    foreach (mig_req[slot]) mig_req[slot].live = 1'b0;
    issued -= outstanding;
    outstanding = 0;
    records.delete();
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // ---- request handshakes (values before this edge)
      if (fh_valid && fh_ready) draw_demand();
      else if (!fh_valid && $urandom_range(0, 99) < 60) draw_demand();
      if (fq_valid && fq_ready) draw_mig();
      else if (!fq_valid && $urandom_range(0, 99) < 40) draw_mig();

      // ---- write buffer lanes of hic_port
      for (int port = 0; port < 2; port++) begin
        automatic int slot = wd_slot[port*5+:5];
        wd_data[port*DataW+:DataW] <= wd_req[port] ? write_buffer[port][slot] : random_line();
        wd_strb[port*StrbW+:StrbW] <= wd_req[port] ? write_strobes[port][slot] : {$urandom, $urandom};
      end
      for (int port = 0; port < 2; port++) begin
        arb_wd_req[port] <= ($urandom_range(0, 99) < 30);
        arb_wd_slot[port*5+:5] <= $urandom;
      end

      // ---- the migration lane of the merge
      if (mig_fr_valid && mig_fr_ready) mig_fr_seen++;
      if (!mig_fr_valid || mig_fr_ready) begin
        automatic bit send = (mig_fr_sent < requests / 20) && ($urandom_range(0, 99) < 10);
        mig_fr_valid <= send;
        mig_fr_tag   <= MigTag;
        mig_fr_data  <= random_line();
        mig_fr_resp  <= `HIC_RESP_OKAY;
        if (send) mig_fr_sent++;
      end

      // ---- demand read returns
      if (fr_valid && fr_ready && !fr_tag[6]) begin
        automatic int port = fr_tag[7];
        automatic int slot = fr_tag[5:0];
        automatic request_t request = demand_read[port][slot];
        if (!request.live) fail($sformatf("fr tag %02x has no open read", fr_tag));
        else begin
          if (request.expect_error) begin
            if (fr_resp != `HIC_RESP_SLVERR) fail($sformatf("fr tag %02x expected SLVERR", fr_tag));
            records[record_key(`HIC_EC_DEM_RD, port[0], fr_tag, {request.host_line[33:0], 6'd0})]--;
          end else if (fr_resp != `HIC_RESP_OKAY) begin
            fail($sformatf("fr tag %02x unexpected resp %0d", fr_tag, fr_resp));
          end else if (!in_set(request.allowed, fr_data)) begin
            fail($sformatf("fr tag %02x line %0d data mismatch", fr_tag, request.line));
          end
          demand_read[port][slot].live = 1'b0;
          outstanding--;
          completed++;
        end
      end

      // ---- demand write completions
      if (fb_valid) begin
        automatic int port = fb_tag[7];
        automatic int slot = fb_tag[4:0];
        automatic request_t request = demand_write[port][slot];
        if (!fb_tag[6] || fb_tag[5]) fail($sformatf("fb tag %02x malformed", fb_tag));
        else if (!request.live) fail($sformatf("fb tag %02x has no open write", fb_tag));
        else begin
          if (request.expect_error) begin
            if (fb_resp != `HIC_RESP_SLVERR) fail($sformatf("fb tag %02x expected SLVERR", fb_tag));
            records[record_key(`HIC_EC_DEM_WR, port[0], fb_tag, {request.host_line[33:0], 6'd0})]--;
          end else begin
            if (fb_resp != `HIC_RESP_OKAY) fail($sformatf("fb tag %02x unexpected resp", fb_tag));
            memory_ref[request.line] = write_value[request.line];
          end
          write_pending[request.line]   = 1'b0;
          demand_write[port][slot].live = 1'b0;
          outstanding--;
          completed++;
        end
      end

      // ---- migration returns
      if (fqr_valid && fqr_ready) begin
        automatic request_t request = mig_req[fqr_slot];
        if (!request.live || request.write)
          fail($sformatf("fqr slot %0d has no open read", fqr_slot));
        else begin
          if (request.expect_error) begin
            if (fqr_resp != `HIC_RESP_SLVERR)
              fail($sformatf("fqr slot %0d expected SLVERR", fqr_slot));
          end else if (fqr_resp[1]) begin
            fail($sformatf("fqr slot %0d unexpected error", fqr_slot));
          end else if (!in_set(request.allowed, fqr_data)) begin
            fail($sformatf("fqr slot %0d line %0d data mismatch", fqr_slot, request.line));
          end
          mig_req[fqr_slot].live = 1'b0;
          outstanding--;
          completed++;
        end
      end
      if (fqb_valid && fqb_ready) begin
        automatic request_t request = mig_req[fqb_slot];
        if (!request.live || !request.write)
          fail($sformatf("fqb slot %0d has no open write", fqb_slot));
        else begin
          if (request.expect_error) begin
            if (fqb_resp != `HIC_RESP_SLVERR)
              fail($sformatf("fqb slot %0d expected SLVERR", fqb_slot));
          end else begin
            if (fqb_resp[1]) fail($sformatf("fqb slot %0d unexpected error", fqb_slot));
            memory_ref[request.line] = write_value[request.line];
          end
          write_pending[request.line] = 1'b0;
          mig_req[fqb_slot].live = 1'b0;
          outstanding--;
          completed++;
        end
      end

      // ---- error records
      if (err_valid) begin
        records_seen++;
        if (err_rec[`HIC_ERR_INFO] != {21'd0, 1'b1, `HIC_RESP_SLVERR})
          fail($sformatf("error record info %06x", err_rec[`HIC_ERR_INFO]));
        if (err_rec[`HIC_ERR_RESP] != `HIC_RESP_SLVERR) fail("error record response not SLVERR");
        records[record_key(
            err_rec[`HIC_ERR_CODE], err_rec[`HIC_ERR_PORT], err_rec[`HIC_ERR_ID],
            err_rec[`HIC_ERR_ADDR]
        )]++;
        records_seen += err_drop;
        records_dropped += err_drop;
      end

      fr_ready  <= ($urandom_range(0, 99) < ready_pct);
      fqr_ready <= ($urandom_range(0, 99) < ready_pct);
      if (fqb_stall_left > 0) begin
        fqb_ready <= 1'b0;
        fqb_stall_left--;
      end else begin
        fqb_ready <= ($urandom_range(0, 99) < ready_pct);
        if (fqb_stall_len > 0 && $urandom_range(0, 99) < 2) fqb_stall_left = fqb_stall_len;
      end

      // ---- far memory: address channels
      if (m_far_arvalid && m_far_arready) begin
        far_txn_t txn;
        txn.id   = m_far_arid;
        txn.line = far_line(m_far_araddr);
        txn.due  = cycle + $urandom_range(1, max_latency);
        txn.beat = 0;
        if (txn.line < 0) fail($sformatf("read address %h outside the far region", m_far_araddr));
        else begin
          txn.error = bad_line[txn.line];
          reads_waiting.push_back(txn);
        end
      end
      if (m_far_awvalid && m_far_awready) begin
        far_txn_t txn;
        txn.id   = m_far_awid;
        txn.line = far_line(m_far_awaddr);
        txn.due  = 0;
        txn.beat = 0;
        if (txn.line < 0) fail($sformatf("write address %h outside the far region", m_far_awaddr));
        else begin
          txn.error = bad_line[txn.line];
          writes_open.push_back(txn);
        end
      end
      m_far_arready <= ($urandom_range(0, 99) < ready_pct);
      m_far_awready <= ($urandom_range(0, 99) < ready_pct);
      m_far_wready  <= ($urandom_range(0, 99) < ready_pct);

      // ---- far memory: write data, paired with addresses in order
      if (m_far_wvalid && m_far_wready) begin
        if (m_far_wlast != (w_beats == 1)) fail("wlast not on the second beat");
        w_collect[w_beats*HalfW+:HalfW] = m_far_wdata;
        w_strobes[w_beats*32+:32] = m_far_wstrb;
        if (w_beats == 1) begin
          w_lines.push_back(w_collect);
          w_line_strobes.push_back(w_strobes);
          w_beats = 0;
        end else begin
          w_beats = 1;
        end
      end
      while (w_lines.size() > 0 && writes_open.size() > 0) begin
        automatic far_txn_t txn = writes_open.pop_front();
        automatic line_t data = w_lines.pop_front();
        automatic logic [StrbW-1:0] strobes = w_line_strobes.pop_front();
        if (!txn.error) far_memory[txn.line] = merge(far_memory[txn.line], data, strobes);
        txn.due = cycle + $urandom_range(1, max_latency);
        writes_done.push_back(txn);
      end

      // ---- far memory: read beats, IDs interleaved
      if (m_far_rvalid && m_far_rready) begin
        reads_waiting[r_current].beat++;
        if (reads_waiting[r_current].beat == 2) reads_waiting.delete(r_current);
        r_current = -1;
        m_far_rvalid <= 1'b0;
      end
      if (r_current < 0 || !m_far_rvalid) begin
        automatic int ready_list[$];
        foreach (reads_waiting[index])
        if (reads_waiting[index].due <= cycle) ready_list.push_back(index);
        if (ready_list.size() > 0 && $urandom_range(0, 99) < ready_pct) begin
          r_current = ready_list[$urandom_range(0, ready_list.size()-1)];
          m_far_rvalid <= 1'b1;
          m_far_rid <= reads_waiting[r_current].id;
          m_far_rdata <= far_memory[reads_waiting[r_current].line][reads_waiting[r_current].beat*HalfW+:HalfW];
          m_far_rresp <= reads_waiting[r_current].error ? `HIC_RESP_SLVERR : ($urandom_range(
              0, 3
          ) == 0 ? `HIC_RESP_EXOKAY : `HIC_RESP_OKAY);
          m_far_rlast <= (reads_waiting[r_current].beat == 1);
        end
      end

      // ---- far memory: write responses, any order
      if (m_far_bvalid && m_far_bready) begin
        writes_done.delete(b_current);
        b_current = -1;
        m_far_bvalid <= 1'b0;
      end
      if (b_current < 0) begin
        automatic int ready_list[$];
        foreach (writes_done[index])
        if (writes_done[index].due <= cycle) ready_list.push_back(index);
        if (ready_list.size() > 0 && $urandom_range(0, 99) < ready_pct) begin
          b_current = ready_list[$urandom_range(0, ready_list.size()-1)];
          m_far_bvalid <= 1'b1;
          m_far_bid <= writes_done[b_current].id;
          m_far_bresp <= writes_done[b_current].error ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;
        end
      end
    end
  end


  // demand errors expected, one record each
  always @(posedge clk) begin
    if (rst_n) begin
      if (fr_valid && fr_ready && !fr_tag[6] && fr_resp == `HIC_RESP_SLVERR) errors_expected++;
      if (fb_valid && fb_resp == `HIC_RESP_SLVERR) errors_expected++;
    end
  end

  // ----------------------------------------------------------------------------
  // Test body
  // ----------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    case (test_name)
      "smoke": begin
        requests = 500;
        ready_pct = 100;
        max_latency = 8;
      end
      "random": begin
        requests = 4000;
        ready_pct = 60;
        max_latency = 60;
      end
      "errors": begin
        requests  = 3000;
        error_pct = 25;
        ready_pct = 60;
      end
      "reset": begin
        requests  = 3000;
        reset_at  = 3000;
        ready_pct = 70;
      end
      // m_far_bready must stay high for every response, the migration ones
      // included, while the copier leaves its responses untaken
      "b_stall": begin
        requests      = 3000;
        ready_pct     = 80;
        fqb_stall_len = 300;
      end
      default: begin
        $display("FAIL far %s seed=%0d unknown test", test_name, seed);
        $finish;
      end
    endcase

    for (int line = 0; line < Lines; line++) begin
      far_memory[line] = random_line();
      memory_ref[line] = far_memory[line];
      bad_line[line]   = ($urandom_range(0, 99) < error_pct);
    end
    cfg_far_base = $urandom & 28'h0FF_FFFF;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      model_reset();
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      // a request waits in the first cycle after reset
      draw_demand();
    end

    fork
      begin
        wait (issued >= requests && outstanding == 0);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (Timeout) @(posedge clk);
        fail($sformatf("time-out with %0d requests open", outstanding));
      end
    join_any
    disable fork;

    if (!far_idle) fail("far_idle low after every response");
    // a dropped record is counted on err_drop and leaves its key one short
    begin
      automatic int missing = 0;
      foreach (records[key]) begin
        if (records[key] > 0 || records[key] < -1)
          fail($sformatf("error record %s count %0d", key, records[key]));
        else if (records[key] == -1) missing++;
      end
      if (missing != records_dropped)
        fail($sformatf("%0d records missing, %0d dropped", missing, records_dropped));
    end
    if (records_seen != errors_expected)
      fail($sformatf("%0d error records for %0d demand errors", records_seen, errors_expected));
    if (completed < requests) fail($sformatf("%0d of %0d requests completed", completed, requests));
    if (mig_fr_seen == 0 && test_name != "smoke") fail("no migration line crossed the merge");

    if (errors == 0)
      $display(
          "PASS far %s seed=%0d requests=%0d demand_errors=%0d records_dropped=%0d cycles=%0d",
          test_name,
          seed,
          completed,
          errors_expected,
          records_dropped,
          cycle
      );
    else $display("FAIL far %s seed=%0d %0d errors", test_name, seed, errors);
    $finish;
  end

  // merged lane: the migration line is passed through
  always @(posedge clk) begin
    if (rst_n && fr_valid && fr_ready && fr_tag[6]) begin
      if (!(mig_fr_valid && mig_fr_ready)) fail("merge passed a migration tag it was not given");
    end
  end

endmodule
