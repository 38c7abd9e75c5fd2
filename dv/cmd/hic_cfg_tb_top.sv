// ============================================================================
// hic_cfg_tb_top.sv : register block unit testbench
// ============================================================================

`include "hic_defs.vh"

module hic_cfg_tb_top;

  parameter int FAR_EN = 0;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  // --------------------------------------------------------------------------
  // Clock, reset and design ports
  // --------------------------------------------------------------------------
  bit clk = 1'b0;
  always #5 clk = ~clk;

  logic                      rst_n = 1'b0;
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [              11:0] paddr = '0;
  logic [              31:0] pwdata = '0;
  logic [               3:0] pstrb = '0;
  wire                       pready;
  wire  [              31:0] prdata;
  wire                       pslverr;
  wire                       cfg_enable;
  wire  [              27:0] cfg_pool_limit;
  wire  [              31:0] cfg_alloc_timeout;
  wire                       cfg_far_online;
  wire  [               7:0] pol_promote_th;
  wire  [              27:0] pol_frame_low_wm;
  wire  [              31:0] epoch;
  wire                       epoch_tick;
  wire                       cmd_valid;
  logic                      cmd_ready = 1'b0;
  wire  [`HIC_CMD_REC_W-1:0] cmd_rec;
  logic                      cpl_valid = 1'b0;
  wire                       cpl_ready;
  logic [`HIC_CPL_REC_W-1:0] cpl_rec = '0;
  logic                      st_busy = 1'b0;
  logic [              27:0] st_pool_limit = 28'd12288;
  logic                      st_gap = 1'b0;
  logic [               1:0] st_far = 2'd0;
  logic                      mig_err_valid = 1'b0;
  logic [    `HIC_ERR_W-1:0] mig_err_rec = '0;
  logic                      far_err_valid = 1'b0;
  logic [    `HIC_ERR_W-1:0] far_err_rec = '0;
  logic                      mig_idle = 1'b1;
  logic                      far_idle = 1'b1;
  wire                       irq;

  hic_cfg #(
      .FAR_EN    (FAR_EN),
      .ERR_DROP_W(3)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (pstrb),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (pready),
      .s_apb_prdata     (prdata),
      .s_apb_pslverr    (pslverr),
      .cfg_enable       (cfg_enable),
      .cfg_host_pages   (),
      .cfg_tt_base      (),
      .cfg_cbmp_base    (),
      .cfg_fbmp_base    (),
      .cfg_mgd_base     (),
      .cfg_mgd_chunks   (),
      .cfg_pool_limit   (cfg_pool_limit),
      .cfg_far_base     (),
      .cfg_far_frames   (),
      .cfg_alloc_timeout(cfg_alloc_timeout),
      .cfg_far_online   (cfg_far_online),
      .pol_promote_th   (pol_promote_th),
      .pol_demote_th    (),
      .pol_sample_rate  (),
      .pol_demote_budget(),
      .pol_frame_low_wm (pol_frame_low_wm),
      .pol_frame_high_wm(),
      .pol_en           (),
      .epoch            (epoch),
      .epoch_tick       (epoch_tick),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_rec          (cmd_rec),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_rec          (cpl_rec),
      .st_busy          (st_busy),
      .st_pool_limit    (st_pool_limit),
      .st_gap           (st_gap),
      .st_far           (st_far),
      .port_err_valid   (1'b0),
      .port_err_rec     ('0),
      .port_err_drop    (3'd0),
      .mc_err_valid     (1'b0),
      .mc_err_rec       ('0),
      .mc_err_drop      (3'd0),
      .lk_err_valid     (1'b0),
      .lk_err_rec       ('0),
      .lk_err_drop      (3'd0),
      .mig_err_valid    (mig_err_valid),
      .mig_err_rec      (mig_err_rec),
      .mig_err_drop     (3'd0),
      .far_err_valid    (far_err_valid),
      .far_err_rec      (far_err_rec),
      .far_err_drop     (3'd0),
      .ev_rd_lines      (2'd0),
      .ev_wr_lines      (2'd0),
      .ev_host_err      (2'd0),
      .ev_meta_hit      (3'd0),
      .ev_meta_miss     (3'd0),
      .ev_meta_wb       (1'b0),
      .ev_ecc_corr      (1'b0),
      .ev_ecc_uncorr    (1'b0),
      .ev_zero_rd       (3'd0),
      .ev_err_page      (3'd0),
      .port_idle        (1'b1),
      .mc_idle          (1'b1),
      .mig_idle         (mig_idle),
      .far_idle         (far_idle),
      .irq              (irq)
  );

  // --------------------------------------------------------------------------
  // Results and APB access
  // --------------------------------------------------------------------------
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint unsigned cycle = 0;
  int far_pulses = 0;
  longint unsigned tick_cycles[$];

  // cycles since the last reset ended
  longint unsigned run_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    run_cycle <= rst_n ? run_cycle + 1 : 0;
    if (rst_n && cfg_far_online) far_pulses++;
    if (rst_n && epoch_tick) tick_cycles.push_back(cycle);
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  task automatic apb(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                     output bit [31:0] rdata, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_expect(bit [11:0] addr, bit [31:0] data, bit error_expected,
                              bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, strb, rdata, error);
    if (error != error_expected)
      fail($sformatf(
           "write %03x = %08x: PSLVERR %0d, expected %0d", addr, data, error, error_expected));
  endtask

  task automatic read_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] rdata;
    bit error;
    apb(1'b0, addr, 0, 0, rdata, error);
    if (error) fail($sformatf("read %03x answered PSLVERR", addr));
    if ((rdata & mask) != (expected & mask))
      fail($sformatf("read %03x: %08x, expected %08x", addr, rdata, expected));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_reset_values();
    read_expect(`HIC_REG_STATUS, 32'h4);
    read_expect(`HIC_REG_ALLOC_TIMEOUT, 32'h1000);
    read_expect(`HIC_REG_PROMOTE_TH, 0);
    read_expect(`HIC_REG_SAMPLE_RATE, 6);
    read_expect(`HIC_REG_DEMOTE_BUDGET, 64);
    read_expect(`HIC_REG_FRAME_LOW_WM, 64);
    read_expect(`HIC_REG_FRAME_HIGH_WM, 256);
    read_expect(`HIC_REG_EPOCH_CYCLES, 1_000_000);
    read_expect(`HIC_REG_POLICY_EN, 2);
    for (int i = 0; i < 8; i++) begin
      bit [31:0] value;
      bit error;
      apb(1'b0, 12'(`HIC_REG_PROMOTE_TH + 4 * i), 0, 0, value, error);
      read_expect(12'(`HIC_REG_ACTIVE_BASE + 4 * i), value);
    end
    read_expect(`HIC_REG_POLICY_COMMIT, 0);
    read_expect(`HIC_REG_EPOCH, 0);
    read_expect(`HIC_REG_CMD_STATUS, 0);
    read_expect(`HIC_REG_CPL_STATUS, 0);
    read_expect(`HIC_REG_IRQ_STATUS, 0);
    read_expect(`HIC_REG_IRQ_ENABLE, 0);
    if (cfg_alloc_timeout != 32'h1000 || pol_frame_low_wm != 64) fail("outputs not at reset values");
    write_expect(12'h064, 32'h1, 1'b1);
    write_expect(12'h0A4, 32'h1, 1'b1);
    write_expect(12'h118, 32'h1, 1'b1);
    write_expect(12'h148, 32'h1, 1'b1);
    write_expect(`HIC_REG_ALLOC_TIMEOUT, 32'h1234_5678, 1'b0, 4'b0101);
    read_expect(`HIC_REG_ALLOC_TIMEOUT, 32'h0034_1078);
    if (cfg_alloc_timeout != 32'h0034_1078) fail("ALLOC_TIMEOUT output differs from the register");
    write_expect(`HIC_REG_PROMOTE_TH, 32'hFFFF_FFFF, 1'b0);
    read_expect(`HIC_REG_PROMOTE_TH, 32'hFF);
    write_expect(`HIC_REG_ACTIVE_BASE, 32'h1, 1'b0);
    read_expect(`HIC_REG_ACTIVE_BASE, 0);
  endtask

  task automatic test_queues();
    bit [31:0] data[4];
    logic [`HIC_CMD_REC_W-1:0] expected[$];
    for (int n = 0; n < 9; n++) begin
      for (int i = 0; i < 4; i++) begin
        data[i] = $urandom;
        write_expect(12'(`HIC_REG_CMD_DATA0 + 4 * i), data[i], 1'b0);
      end
      read_expect(`HIC_REG_CMD_DATA0, {16'd0, data[0][15:0]});
      read_expect(`HIC_REG_CMD_DATA3, data[3]);
      write_expect(`HIC_REG_CMD_PUSH, 32'h0, 1'b0, 4'h0);
      write_expect(`HIC_REG_CMD_PUSH, 32'h1, n == 8, 4'h2);
      if (n < 8) expected.push_back({data[3][23:0], data[2], data[1], data[0][15:0]});
    end
    read_expect(`HIC_REG_CMD_STATUS, 8);
    read_expect(`HIC_REG_STATUS, 32'h0);
    st_busy = 1'b1;
    read_expect(`HIC_REG_CMD_STATUS, 32'h108);
    read_expect(`HIC_REG_STATUS, 32'h8);
    while (expected.size() > 0) begin
      @(negedge clk);
      cmd_ready = $urandom_range(1);
      @(posedge clk);
      if (cmd_ready) begin
        if (!cmd_valid) fail("command queue empty with records pushed");
        else if (cmd_rec != expected[0])
          fail($sformatf("command record %h, expected %h", cmd_rec, expected[0]));
        void'(expected.pop_front());
      end
    end
    @(negedge clk);
    cmd_ready = 1'b0;
    @(posedge clk);
    if (cmd_valid) fail("command queue holds more than was pushed");
    st_busy = 1'b0;
    read_expect(`HIC_REG_STATUS, 32'h4);

    // completions
    write_expect(`HIC_REG_CPL_POP, 32'h1, 1'b0);
    read_expect(`HIC_REG_CPL_DATA0, 0);
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      cpl_valid = 1'b1;
      cpl_rec   = {32'(n * 7), 12'd0, 4'(n % 4), 8'(n), 8'h02};
      @(posedge clk);
      if (!cpl_ready) fail($sformatf("cpl_ready low with %0d completions", n));
      @(negedge clk);
      cpl_valid = 1'b0;
    end
    @(posedge clk);
    if (cpl_ready) fail("cpl_ready high with 8 completions held");
    read_expect(`HIC_REG_CPL_STATUS, 8);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h1);
    for (int n = 0; n < 8; n++) begin
      read_expect(`HIC_REG_CPL_DATA0, {12'd0, 4'(n % 4), 8'(n), 8'h02});
      read_expect(`HIC_REG_CPL_DATA1, 32'(n * 7));
      write_expect(`HIC_REG_CPL_POP, 32'h0, 1'b0, 4'h0);
      write_expect(`HIC_REG_CPL_POP, 32'h0, 1'b0, 4'h8);
    end
    read_expect(`HIC_REG_CPL_STATUS, 0);
    read_expect(`HIC_REG_CPL_DATA1, 0);
  endtask

  task automatic test_irq();
    if (irq) fail("irq high with no cause enabled");
    write_expect(`HIC_REG_IRQ_ENABLE, 32'hF, 1'b0);
    read_expect(`HIC_REG_IRQ_ENABLE, 32'hF);
    @(negedge clk);
    cpl_valid = 1'b1;
    cpl_rec   = {32'd0, 12'd0, 4'd0, 8'd9, 8'h08};
    @(negedge clk);
    cpl_valid = 1'b0;
    wait_cycles(2);
    if (!irq) fail("irq low with CMD_DONE set and enabled");
    write_expect(`HIC_REG_IRQ_STATUS, 32'h1, 1'b0, 4'h0);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h1);
    write_expect(`HIC_REG_IRQ_STATUS, 32'h1, 1'b0);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h0);
    if (irq) fail("irq high after its cause was cleared");

    // ERROR from the codes of the migration and far lanes
    @(negedge clk);
    far_err_valid = 1'b1;
    far_err_rec = '0;
    far_err_rec[`HIC_ERR_CODE] = `HIC_EC_DEM_RD;
    @(negedge clk);
    far_err_valid = 1'b0;
    wait_cycles(2);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h0);
    read_expect(`HIC_REG_ELOG_DATA0, `HIC_EC_DEM_RD, 32'hFF);
    write_expect(`HIC_REG_IRQ_ENABLE, 32'h2, 1'b0);
    @(negedge clk);
    mig_err_valid = 1'b1;
    mig_err_rec = '0;
    mig_err_rec[`HIC_ERR_CODE] = `HIC_EC_MALFORMED;
    @(negedge clk);
    mig_err_valid = 1'b0;
    wait_cycles(2);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h2);
    write_expect(`HIC_REG_IRQ_STATUS, 32'h2, 1'b0);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h0);
    @(negedge clk);
    mig_err_valid = 1'b1;
    mig_err_rec[`HIC_ERR_CODE] = `HIC_EC_FAR;
    @(negedge clk);
    mig_err_valid = 1'b0;
    wait_cycles(2);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h2);
    if (!irq) fail("irq low with ERROR set and enabled");
    read_expect(`HIC_REG_ELOG_STATUS, 32'h3, 32'h1F);
    write_expect(`HIC_REG_ELOG_POP, 32'h1, 1'b0);
    read_expect(`HIC_REG_ELOG_DATA0, `HIC_EC_MALFORMED, 32'hFF);
    write_expect(`HIC_REG_ELOG_POP, 32'h1, 1'b0);
    read_expect(`HIC_REG_ELOG_DATA0, `HIC_EC_FAR, 32'hFF);
    write_expect(`HIC_REG_IRQ_STATUS, 32'hF, 1'b0);
    if (irq) fail("irq high after every cause was cleared");
  endtask

  task automatic test_policy();
    longint unsigned start;
    write_expect(`HIC_REG_PROMOTE_TH, 32'h5, 1'b0);
    write_expect(`HIC_REG_FRAME_LOW_WM, 32'h123, 1'b0);
    write_expect(`HIC_REG_EPOCH_CYCLES, 32'd10, 1'b0);
    write_expect(`HIC_REG_IRQ_ENABLE, 32'h8, 1'b0);
    write_expect(`HIC_REG_POLICY_COMMIT, 32'h1, 1'b0);
    read_expect(`HIC_REG_POLICY_COMMIT, 32'h1);
    read_expect(`HIC_REG_ACTIVE_BASE, 0);
    if (pol_promote_th != 0) fail("shadow value reached the active set before the tick");
    start = cycle;
    while (tick_cycles.size() == 0 && cycle - start < WATCHDOG_CYCLES) @(posedge clk);
    if (tick_cycles.size() == 0) begin
      fail("no epoch tick");
      return;
    end
    // the reset epoch is 1,000,000 cycles long and starts after reset
    if (tick_cycles[0] < 1_000_000 || tick_cycles[0] > 1_000_010)
      fail($sformatf("first tick at cycle %0d", tick_cycles[0]));
    if (pol_promote_th != 5 || pol_frame_low_wm != 28'h123)
      fail("active set not copied at the tick");
    read_expect(`HIC_REG_POLICY_COMMIT, 32'h0);
    read_expect(`HIC_REG_ACTIVE_BASE, 32'h5);
    read_expect(12'(`HIC_REG_ACTIVE_BASE + 'h18), 32'd10);
    read_expect(`HIC_REG_EPOCH, 32'd1, 32'hFFFF_FFFE);
    read_expect(`HIC_REG_IRQ_STATUS, 32'h8);
    if (!irq) fail("irq low with POLICY set and enabled");
    while (tick_cycles.size() < 4) @(posedge clk);
    for (int i = 1; i < 4; i++)
      if (tick_cycles[i] - tick_cycles[i-1] != 64)
        fail($sformatf(
             "epoch %0d lasted %0d cycles, expected 64", i, tick_cycles[i] - tick_cycles[i-1]));
    if (epoch != 32'd4) fail($sformatf("EPOCH %0d after four ticks", epoch));
  endtask

  task automatic test_status();
    read_expect(`HIC_REG_POOL_LIMIT, 0);
    write_expect(`HIC_REG_POOL_LIMIT, 32'd16384, 1'b0);
    write_expect(`HIC_REG_FAR_FRAMES, 32'd8, 1'b0);
    read_expect(`HIC_REG_POOL_LIMIT, 32'd16384);
    st_gap   = 1'b1;
    st_far   = 2'd2;
    mig_idle = 1'b0;
    read_expect(`HIC_REG_STATUS, 32'h60);
    mig_idle = 1'b1;
    far_idle = 1'b0;
    read_expect(`HIC_REG_STATUS, 32'h60);
    far_idle = 1'b1;
    read_expect(`HIC_REG_STATUS, 32'h64);
    write_expect(`HIC_REG_CTRL, 32'h1, 1'b0);
    read_expect(`HIC_REG_POOL_LIMIT, 32'd12288);
    if (cfg_pool_limit != 28'd16384) fail("programmed pool limit output changed at enable");
    read_expect(`HIC_REG_STATUS, 32'h67);
    write_expect(`HIC_REG_CTRL, 32'h0, 1'b0);
    write_expect(`HIC_REG_CTRL, 32'h1, 1'b0);
    wait_cycles(4);
    if (far_pulses != (FAR_EN != 0 ? 1 : 0))
      fail($sformatf("%0d far online pulses, expected %0d", far_pulses, FAR_EN != 0));
  endtask

  // Cycle stamps of the error log. Records are injected at random gaps on
  // the migration and far lanes, and each stamp must advance by exactly the
  // cycles between two injections. A second reset restarts the count.
  task automatic inject_error(bit far_lane, bit [7:0] code, output longint unsigned at);
    @(negedge clk);
    if (far_lane) begin
      far_err_valid = 1'b1;
      far_err_rec = '0;
      far_err_rec[`HIC_ERR_CODE] = code;
    end else begin
      mig_err_valid = 1'b1;
      mig_err_rec = '0;
      mig_err_rec[`HIC_ERR_CODE] = code;
    end
    at = run_cycle;
    @(negedge clk);
    far_err_valid = 1'b0;
    mig_err_valid = 1'b0;
  endtask

  task automatic check_stamps(int count, string phase);
    longint unsigned injected[$];
    bit [31:0] stamps[$];
    bit [31:0] value;
    bit error;
    for (int n = 0; n < count; n++) begin
      longint unsigned at;
      wait_cycles($urandom_range(3, 400));
      inject_error(n[0], 8'(`HIC_EC_DEM_RD + n), at);
      injected.push_back(at);
    end
    wait_cycles(4);
    read_expect(`HIC_REG_ELOG_STATUS, 32'(count), 32'h1F);
    for (int n = 0; n < count; n++) begin
      read_expect(`HIC_REG_ELOG_DATA0, 32'(`HIC_EC_DEM_RD + n), 32'hFF);
      apb(1'b0, `HIC_REG_ELOG_DATA3, 0, 0, value, error);
      if (error) fail("ELOG_DATA3 read answered PSLVERR");
      stamps.push_back(value);
      write_expect(`HIC_REG_ELOG_POP, 32'h1, 1'b0);
    end
    // the first stamp counts from the end of reset, within the capture delay
    if (stamps[0] > injected[0] + 2 || stamps[0] + 2 < injected[0])
      fail($sformatf("%s: first stamp %0d, injected %0d cycles after reset", phase, stamps[0],
                     injected[0]));
    for (int n = 1; n < count; n++) begin
      if (longint'(stamps[n] - stamps[n-1]) != longint'(injected[n] - injected[n-1]))
        fail($sformatf("%s: stamps %0d and %0d for records injected %0d cycles apart", phase,
                       stamps[n-1], stamps[n], injected[n] - injected[n-1]));
    end
  endtask

  task automatic test_elog_stamp();
    check_stamps(6, "first reset");
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles($urandom_range(2, 50));
    @(negedge clk);
    rst_n = 1'b1;
    read_expect(`HIC_REG_ELOG_STATUS, 32'h0, 32'h1F);
    check_stamps(6, "second reset");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "queues";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait_cycles(3);
    if (irq) fail("irq high in reset");
    rst_n = 1'b1;
    wait_cycles(2);
    case (test_name)
      "reset_values": test_reset_values();
      "queues": test_queues();
      "irq": test_irq();
      "policy": test_policy();
      "status": test_status();
      "elog_stamp": test_elog_stamp();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(4);
    if (errors == 0) $display("PASS cfg_%s %s seed=%0d", FAR_EN ? "f" : "n", test_name, seed);
    else
      $display("FAIL cfg_%s %s seed=%0d %0d errors", FAR_EN ? "f" : "n", test_name, seed, errors);
    $finish;
  end

endmodule
