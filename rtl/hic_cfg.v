// ============================================================================
// hic_cfg.v : APB registers, queues, interrupts and error log
// ============================================================================

`include "hic_defs.vh"

module hic_cfg #(
    parameter integer FAR_EN             = 0,
    parameter integer ERR_DROP_W         = 3,
    parameter integer EPOCH_CYCLES_RESET = 1000000
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`HIC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`HIC_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [`HIC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // configuration
    output wire                   cfg_enable,
    output wire [`HIC_PAGE_W-1:0] cfg_host_pages,
    output wire [`HIC_PAGE_W-1:0] cfg_tt_base,
    output wire [`HIC_PAGE_W-1:0] cfg_cbmp_base,
    output wire [`HIC_PAGE_W-1:0] cfg_fbmp_base,
    output wire [`HIC_PAGE_W-1:0] cfg_mgd_base,
    output wire [ `HIC_IDX_W-1:0] cfg_mgd_chunks,
    output wire [ `HIC_IDX_W-1:0] cfg_pool_limit,
    output wire [`HIC_PAGE_W-1:0] cfg_far_base,
    output wire [ `HIC_IDX_W-1:0] cfg_far_frames,
    output wire [           31:0] cfg_alloc_timeout,
    output wire                   cfg_far_online,

    // policy and epochs
    output wire [ 7:0] pol_promote_th,
    output wire [ 7:0] pol_demote_th,
    output wire [ 3:0] pol_sample_rate,
    output wire [15:0] pol_demote_budget,
    output wire [27:0] pol_frame_low_wm,
    output wire [27:0] pol_frame_high_wm,
    output wire [ 3:0] pol_en,
    output wire [31:0] epoch,
    output wire        epoch_tick,

    // command and completion queues
    output wire                      cmd_valid,
    input  wire                      cmd_ready,
    output wire [`HIC_CMD_REC_W-1:0] cmd_rec,
    input  wire                      cpl_valid,
    output wire                      cpl_ready,
    input  wire [`HIC_CPL_REC_W-1:0] cpl_rec,
    input  wire                      st_busy,
    input  wire [    `HIC_IDX_W-1:0] st_pool_limit,
    input  wire                      st_gap,
    input  wire [               1:0] st_far,

    // error lanes
    input wire                  port_err_valid,
    input wire [`HIC_ERR_W-1:0] port_err_rec,
    input wire [ERR_DROP_W-1:0] port_err_drop,
    input wire                  mc_err_valid,
    input wire [`HIC_ERR_W-1:0] mc_err_rec,
    input wire [ERR_DROP_W-1:0] mc_err_drop,
    input wire                  lk_err_valid,
    input wire [`HIC_ERR_W-1:0] lk_err_rec,
    input wire [ERR_DROP_W-1:0] lk_err_drop,
    input wire                  mig_err_valid,
    input wire [`HIC_ERR_W-1:0] mig_err_rec,
    input wire [ERR_DROP_W-1:0] mig_err_drop,
    input wire                  far_err_valid,
    input wire [`HIC_ERR_W-1:0] far_err_rec,
    input wire [ERR_DROP_W-1:0] far_err_drop,

    // event increments
    input wire [             1:0] ev_rd_lines,
    input wire [             1:0] ev_wr_lines,
    input wire [             1:0] ev_host_err,
    input wire [`HIC_MC_BANK_W:0] ev_meta_hit,
    input wire [`HIC_MC_BANK_W:0] ev_meta_miss,
    input wire                    ev_meta_wb,
    input wire                    ev_ecc_corr,
    input wire                    ev_ecc_uncorr,
    input wire [`HIC_MC_BANK_W:0] ev_zero_rd,
    input wire [`HIC_MC_BANK_W:0] ev_err_page,

    // idle and interrupt
    input  wire port_idle,
    input  wire mc_idle,
    input  wire mig_idle,
    input  wire far_idle,
    output wire irq
);

  localparam integer DataW = `HIC_APB_DATA_W;
  localparam integer GeomW = `HIC_PAGE_W;
  localparam integer Lanes = 5;
  localparam integer ElogDepth = 16;
  localparam integer CycleW = 32;
  localparam integer RecordW = `HIC_ERR_W + CycleW;
  localparam integer ElogCountW = $clog2(ElogDepth + 1);
  localparam integer DroppedW = 16;
  localparam integer DropSumW = 6;
  localparam integer CmdDepth = 8;
  localparam integer CplDepth = 8;
  localparam integer QueueCountW = $clog2(CmdDepth + 1);
  localparam integer Arg2W = `HIC_CMD_REC_W - 2 * DataW - 16;
  localparam integer CodeLsb = `HIC_ERR_W - 8;
  localparam integer IrqW = 4;
  localparam integer IrqCmdDone = 0;
  localparam integer IrqError = 1;
  localparam integer IrqElogOvf = 2;
  localparam integer IrqPolicy = 3;
  localparam [31:0] AllocTimeoutReset = 32'h0000_1000;
  localparam integer Counters = `HIC_CNTS;
  localparam integer CounterW = 32;
  localparam integer IncrementW = `HIC_MC_BANK_W + 1;
  localparam integer CounterIndexW = $clog2(Counters);
  localparam integer WordW = `HIC_APB_ADDR_W - 2;
  localparam [`HIC_APB_ADDR_W-1:0] CounterBase = `HIC_REG_CNT_BASE;
  localparam [WordW-1:0] CounterBaseWord = CounterBase[`HIC_APB_ADDR_W-1:2];
  localparam [WordW-1:0] CounterCount = Counters[WordW-1:0];

  // ----------------------------------------------------------------------------
  // APB access phases
  // ----------------------------------------------------------------------------
  // Decode, read data and the error answer are registered in the setup phase
  // and presented in the access phase, so PREADY never waits.
  reg pready_reg;
  reg [DataW-1:0] prdata_reg;
  reg pslverr_reg;

  wire setup = s_apb_psel && !pready_reg;
  wire access = s_apb_psel && s_apb_penable && pready_reg;
  wire write_commit = access && s_apb_pwrite && !pslverr_reg;

  wire [`HIC_APB_ADDR_W-1:0] reg_addr = {s_apb_paddr[`HIC_APB_ADDR_W-1:2], 2'b00};

  // register select
  wire sel_ctrl = (reg_addr == `HIC_REG_CTRL);
  wire sel_host_pages = (reg_addr == `HIC_REG_HOST_PAGES);
  wire sel_tt_base = (reg_addr == `HIC_REG_TT_BASE);
  wire sel_cbmp_base = (reg_addr == `HIC_REG_CBMP_BASE);
  wire sel_fbmp_base = (reg_addr == `HIC_REG_FBMP_BASE);
  wire sel_mgd_base = (reg_addr == `HIC_REG_MGD_BASE);
  wire sel_mgd_chunks = (reg_addr == `HIC_REG_MGD_CHUNKS);
  wire sel_pool_limit = (reg_addr == `HIC_REG_POOL_LIMIT);
  wire sel_far_base = (reg_addr == `HIC_REG_FAR_BASE);
  wire sel_far_frames = (reg_addr == `HIC_REG_FAR_FRAMES);
  wire sel_elog_pop = (reg_addr == `HIC_REG_ELOG_POP);
  wire sel_elog_status = (reg_addr == `HIC_REG_ELOG_STATUS);
  wire sel_cnt_ctrl = (reg_addr == `HIC_REG_CNT_CTRL);
  wire sel_alloc_timeout = (reg_addr == `HIC_REG_ALLOC_TIMEOUT);
  wire sel_cmd_data0 = (reg_addr == `HIC_REG_CMD_DATA0);
  wire sel_cmd_data1 = (reg_addr == `HIC_REG_CMD_DATA1);
  wire sel_cmd_data2 = (reg_addr == `HIC_REG_CMD_DATA2);
  wire sel_cmd_data3 = (reg_addr == `HIC_REG_CMD_DATA3);
  wire sel_cmd_push = (reg_addr == `HIC_REG_CMD_PUSH);
  wire sel_cpl_pop = (reg_addr == `HIC_REG_CPL_POP);
  wire sel_irq_status = (reg_addr == `HIC_REG_IRQ_STATUS);
  wire sel_irq_enable = (reg_addr == `HIC_REG_IRQ_ENABLE);

  wire [DataW-1:0] strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire any_strobe = |s_apb_pstrb;

  wire                       sel_geometry = sel_host_pages || sel_tt_base || sel_cbmp_base ||
      sel_fbmp_base || sel_mgd_base || sel_mgd_chunks || sel_pool_limit || sel_far_base ||
      sel_far_frames;

  // ----------------------------------------------------------------------------
  // Control and geometry registers
  // ----------------------------------------------------------------------------
  reg enable_reg;
  reg geometry_lock_reg;
  reg [GeomW-1:0] host_pages_reg;
  reg [GeomW-1:0] tt_base_reg;
  reg [GeomW-1:0] cbmp_base_reg;
  reg [GeomW-1:0] fbmp_base_reg;
  reg [GeomW-1:0] mgd_base_reg;
  reg [GeomW-1:0] mgd_chunks_reg;
  reg [GeomW-1:0] pool_limit_reg;
  reg [GeomW-1:0] far_base_reg;
  reg [GeomW-1:0] far_frames_reg;

  wire [GeomW-1:0] geometry_mask = {
    {(GeomW - 24) {s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [GeomW-1:0] geometry_data = s_apb_pwdata[GeomW-1:0] & geometry_mask;

  reg far_online_reg;
  reg far_opening_reg;

  wire enable_write = write_commit && sel_ctrl && s_apb_pstrb[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg        <= 1'b0;
      geometry_lock_reg <= 1'b0;
    end else if (enable_write) begin
      enable_reg <= s_apb_pwdata[0];
      if (s_apb_pwdata[0]) begin
        geometry_lock_reg <= 1'b1;
      end
    end
  end

  // In variant F the far tier comes online with the first enable that finds
  // far frames programmed.
  always @(posedge clk) begin
    if (!rst_n) begin
      far_online_reg <= 1'b0;
    end else begin
      far_online_reg <= (FAR_EN != 0) && enable_write && s_apb_pwdata[0] && !geometry_lock_reg &&
          (far_frames_reg != {GeomW{1'b0}});
    end
  end

  // STATUS shows the tier online from the enable, while the far-frame pool
  // opens a few cycles later.
  always @(posedge clk) begin
    if (!rst_n) begin
      far_opening_reg <= 1'b0;
    end else if (far_online_reg) begin
      far_opening_reg <= 1'b1;
    end else if (st_far != `HIC_FAR_OFFLINE) begin
      far_opening_reg <= 1'b0;
    end
  end

  wire [1:0] status_far = (far_online_reg || far_opening_reg) ? `HIC_FAR_ONLINE : st_far;

  // A geometry write after the lock never reaches here, because setup answers
  // it with PSLVERR and write_commit stays low.
  always @(posedge clk) begin
    if (!rst_n) begin
      host_pages_reg <= {GeomW{1'b0}};
      tt_base_reg    <= {GeomW{1'b0}};
      cbmp_base_reg  <= {GeomW{1'b0}};
      fbmp_base_reg  <= {GeomW{1'b0}};
      mgd_base_reg   <= {GeomW{1'b0}};
      mgd_chunks_reg <= {GeomW{1'b0}};
      pool_limit_reg <= {GeomW{1'b0}};
      far_base_reg   <= {GeomW{1'b0}};
      far_frames_reg <= {GeomW{1'b0}};
    end else if (write_commit) begin
      if (sel_host_pages) begin
        host_pages_reg <= (host_pages_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_tt_base) begin
        tt_base_reg <= (tt_base_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_cbmp_base) begin
        cbmp_base_reg <= (cbmp_base_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_fbmp_base) begin
        fbmp_base_reg <= (fbmp_base_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_mgd_base) begin
        mgd_base_reg <= (mgd_base_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_mgd_chunks) begin
        mgd_chunks_reg <= (mgd_chunks_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_pool_limit) begin
        pool_limit_reg <= (pool_limit_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_far_base) begin
        far_base_reg <= (far_base_reg & ~geometry_mask) | geometry_data;
      end
      if (sel_far_frames) begin
        far_frames_reg <= (far_frames_reg & ~geometry_mask) | geometry_data;
      end
    end
  end

  assign cfg_enable     = enable_reg;
  assign cfg_host_pages = host_pages_reg;
  assign cfg_tt_base    = tt_base_reg;
  assign cfg_cbmp_base  = cbmp_base_reg;
  assign cfg_fbmp_base  = fbmp_base_reg;
  assign cfg_mgd_base   = mgd_base_reg;
  assign cfg_mgd_chunks = mgd_chunks_reg;
  assign cfg_pool_limit = pool_limit_reg;
  assign cfg_far_base   = far_base_reg;
  assign cfg_far_frames = far_frames_reg;
  assign cfg_far_online = far_online_reg;

  reg [31:0] alloc_timeout_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_timeout_reg <= AllocTimeoutReset;
    end else if (write_commit && sel_alloc_timeout) begin
      alloc_timeout_reg <= (alloc_timeout_reg & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
    end
  end

  assign cfg_alloc_timeout = alloc_timeout_reg;

  // ----------------------------------------------------------------------------
  // Policy set and epochs
  // ----------------------------------------------------------------------------
  wire [DataW-1:0] policy_read_data;
  wire policy_read_hit;
  wire policy_copied;

  hic_cfg_pol #(
      .EPOCH_CYCLES_RESET(EPOCH_CYCLES_RESET)
  ) u_pol (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_commit     (write_commit),
      .reg_addr         (reg_addr),
      .write_data       (s_apb_pwdata),
      .write_strb       (s_apb_pstrb),
      .read_data        (policy_read_data),
      .read_hit         (policy_read_hit),
      .pol_promote_th   (pol_promote_th),
      .pol_demote_th    (pol_demote_th),
      .pol_sample_rate  (pol_sample_rate),
      .pol_demote_budget(pol_demote_budget),
      .pol_frame_low_wm (pol_frame_low_wm),
      .pol_frame_high_wm(pol_frame_high_wm),
      .pol_en           (pol_en),
      .epoch            (epoch),
      .epoch_tick       (epoch_tick),
      .policy_copied    (policy_copied)
  );

  // ----------------------------------------------------------------------------
  // Command and completion queues
  // ----------------------------------------------------------------------------
  reg [15:0] cmd_data0_reg;
  reg [DataW-1:0] cmd_data1_reg;
  reg [DataW-1:0] cmd_data2_reg;
  reg [DataW-1:0] cmd_data3_reg;

  wire cmd_full;
  wire cmd_empty;
  wire [QueueCountW-1:0] cmd_count;
  wire cpl_full;
  wire cpl_empty;
  wire [QueueCountW-1:0] cpl_count;
  wire [`HIC_CPL_REC_W-1:0] cpl_head;

  // Only bit 0 of argument 2 has a meaning, so the record keeps its low 24
  // bits and fits the 104-bit command lane.
  wire [`HIC_CMD_REC_W-1:0] cmd_push_data = {
    cmd_data3_reg[Arg2W-1:0], cmd_data2_reg, cmd_data1_reg, cmd_data0_reg
  };

  // A push is refused in the setup phase when the queue is full. Only this
  // block pushes, so a queue with room at setup still has room at access.
  wire cmd_push = write_commit && sel_cmd_push && any_strobe;
  wire cpl_pop = write_commit && sel_cpl_pop && any_strobe && !cpl_empty;
  wire cpl_push = cpl_valid && !cpl_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_data0_reg <= 16'd0;
      cmd_data1_reg <= {DataW{1'b0}};
      cmd_data2_reg <= {DataW{1'b0}};
      cmd_data3_reg <= {DataW{1'b0}};
    end else if (write_commit) begin
      if (sel_cmd_data0) begin
        cmd_data0_reg <= (cmd_data0_reg & ~strobe_mask[15:0]) | (s_apb_pwdata[15:0] & strobe_mask[15:0]);
      end
      if (sel_cmd_data1) begin
        cmd_data1_reg <= (cmd_data1_reg & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
      end
      if (sel_cmd_data2) begin
        cmd_data2_reg <= (cmd_data2_reg & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
      end
      if (sel_cmd_data3) begin
        cmd_data3_reg <= (cmd_data3_reg & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
      end
    end
  end

  hic_fifo #(
      .WIDTH(`HIC_CMD_REC_W),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_push),
      .push_data(cmd_push_data),
      .full     (cmd_full),
      .pop      (cmd_valid && cmd_ready),
      .pop_data (cmd_rec),
      .empty    (cmd_empty),
      .count    (cmd_count)
  );

  hic_fifo #(
      .WIDTH(`HIC_CPL_REC_W),
      .DEPTH(CplDepth)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cpl_push),
      .push_data(cpl_rec),
      .full     (cpl_full),
      .pop      (cpl_pop),
      .pop_data (cpl_head),
      .empty    (cpl_empty),
      .count    (cpl_count)
  );

  assign cmd_valid = !cmd_empty;
  assign cpl_ready = !cpl_full;

  // A command waiting in the queue keeps the block busy.
  wire block_idle = port_idle && mc_idle && mig_idle && far_idle && cmd_empty;

  // ----------------------------------------------------------------------------
  // Error log capture
  // ----------------------------------------------------------------------------
  reg [CycleW-1:0] cycle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= {CycleW{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
    end
  end

  wire [Lanes-1:0] lane_valid = {
    far_err_valid, mig_err_valid, lk_err_valid, mc_err_valid, port_err_valid
  };
  wire [Lanes*`HIC_ERR_W-1:0] lane_rec = {
    far_err_rec, mig_err_rec, lk_err_rec, mc_err_rec, port_err_rec
  };
  wire [Lanes*ERR_DROP_W-1:0] lane_drop = {
    far_err_drop, mig_err_drop, lk_err_drop, mc_err_drop, port_err_drop
  };
  wire [Lanes-1:0] lane_irq;

  reg [Lanes-1:0] hold_valid_reg;
  reg [RecordW-1:0] hold_rec_reg[0:Lanes-1];
  wire [Lanes-1:0] grant;
  wire [Lanes-1:0] arrival_drop;

  wire elog_full;
  wire elog_empty;
  wire [ElogCountW-1:0] elog_count;
  wire [RecordW-1:0] elog_head;
  wire elog_push = (|hold_valid_reg) && !elog_full;
  wire grant_drop = (|hold_valid_reg) && elog_full;
  wire elog_pop = write_commit && sel_elog_pop && (|s_apb_pstrb) && !elog_empty;
  reg [RecordW-1:0] elog_push_data;

  hic_rr_arb #(
      .N(Lanes)
  ) u_elog_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (hold_valid_reg),
      .advance(1'b1),
      .grant  (grant)
  );

  // One record waits per lane. A record that arrives while its lane still
  // waits, or that is granted while the log is full, is dropped.
  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_hold
      wire room = !hold_valid_reg[lane] || grant[lane];

      wire [7:0] code = lane_rec[lane*`HIC_ERR_W+CodeLsb+:8];

      assign arrival_drop[lane] = lane_valid[lane] && !room;

      // interrupt causes, decoded before the record can be dropped
      assign lane_irq[lane] = lane_valid[lane] && ((code == `HIC_EC_META_UNC) ||
          (code == `HIC_EC_META_FILL) || (code == `HIC_EC_META_WB) ||
          (code == `HIC_EC_MALFORMED) || (code == `HIC_EC_FAR));

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_valid_reg[lane] <= 1'b0;
          hold_rec_reg[lane]   <= {RecordW{1'b0}};
        end else if (lane_valid[lane] && room) begin
          hold_valid_reg[lane] <= 1'b1;
          hold_rec_reg[lane]   <= {lane_rec[lane*`HIC_ERR_W+:`HIC_ERR_W], cycle_reg};
        end else if (grant[lane]) begin
          hold_valid_reg[lane] <= 1'b0;
        end
      end
    end
  endgenerate

  integer grant_index;
  integer drop_index;

  always @(*) begin
    elog_push_data = {RecordW{1'b0}};
    for (grant_index = 0; grant_index < Lanes; grant_index = grant_index + 1) begin
      if (grant[grant_index]) begin
        elog_push_data = hold_rec_reg[grant_index];
      end
    end
  end

  hic_fifo #(
      .WIDTH(RecordW),
      .DEPTH(ElogDepth)
  ) u_elog_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (elog_push),
      .push_data(elog_push_data),
      .full     (elog_full),
      .pop      (elog_pop),
      .pop_data (elog_head),
      .empty    (elog_empty),
      .count    (elog_count)
  );

  // ----------------------------------------------------------------------------
  // Overflow and dropped count
  // ----------------------------------------------------------------------------
  reg [DropSumW-1:0] drop_sum;

  always @(*) begin
    drop_sum = {{(DropSumW - 1) {1'b0}}, grant_drop};
    for (drop_index = 0; drop_index < Lanes; drop_index = drop_index + 1) begin
      drop_sum = drop_sum + {{(DropSumW - 1) {1'b0}}, arrival_drop[drop_index]} +
          {{(DropSumW - ERR_DROP_W) {1'b0}}, lane_drop[drop_index*ERR_DROP_W+:ERR_DROP_W]};
    end
  end

  reg overflow_reg;
  reg [DroppedW-1:0] dropped_reg;

  wire overflow_clear = write_commit && sel_elog_status && s_apb_pstrb[1] && s_apb_pwdata[8];
  wire [DroppedW-1:0] dropped_base = overflow_clear ? {DroppedW{1'b0}} : dropped_reg;
  wire [DroppedW:0] dropped_sum = {1'b0, dropped_base} +
      {{(DroppedW + 1 - DropSumW) {1'b0}}, drop_sum};

  // The dropped count saturates so that it never reads low after a burst.
  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg <= 1'b0;
      dropped_reg  <= {DroppedW{1'b0}};
    end else begin
      overflow_reg <= (overflow_reg && !overflow_clear) || (drop_sum != {DropSumW{1'b0}});
      dropped_reg  <= dropped_sum[DroppedW] ? {DroppedW{1'b1}} : dropped_sum[DroppedW-1:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Interrupts
  // ----------------------------------------------------------------------------
  reg [IrqW-1:0] irq_status_reg;
  reg [IrqW-1:0] irq_enable_reg;
  reg            irq_reg;
  reg [IrqW-1:0] irq_set;

  wire [IrqW-1:0] irq_clear = (write_commit && sel_irq_status && s_apb_pstrb[0]) ?
      s_apb_pwdata[IrqW-1:0] : {IrqW{1'b0}};
  wire irq_enable_write = write_commit && sel_irq_enable && s_apb_pstrb[0];

  always @(*) begin
    irq_set             = {IrqW{1'b0}};
    irq_set[IrqCmdDone] = cpl_push;
    irq_set[IrqError]   = |lane_irq;
    irq_set[IrqElogOvf] = (drop_sum != {DropSumW{1'b0}});
    irq_set[IrqPolicy]  = policy_copied;
  end

  // An event in the cycle of its clear leaves the bit set.
  wire [IrqW-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
  wire [IrqW-1:0] irq_enable_next = irq_enable_write ? s_apb_pwdata[IrqW-1:0] : irq_enable_reg;

  // The output leaves a flop of its own, loaded from the next values of both
  // registers, so it follows them in the same cycle and cannot glitch when
  // one bit clears as another sets.
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IrqW{1'b0}};
      irq_enable_reg <= {IrqW{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = rst_n && irq_reg;

  // ----------------------------------------------------------------------------
  // Event counters
  // ----------------------------------------------------------------------------
  reg [Counters*IncrementW-1:0] increment_reg;
  reg [Counters*IncrementW-1:0] increment_next;
  reg [CounterW-1:0] counter_reg[0:Counters-1];

  wire counter_clear = write_commit && sel_cnt_ctrl && s_apb_pstrb[0] && s_apb_pwdata[0];

  always @(*) begin
    increment_next = {(Counters * IncrementW) {1'b0}};
    increment_next[`HIC_CNT_RD_LINES*IncrementW+:IncrementW] = {1'b0, ev_rd_lines};
    increment_next[`HIC_CNT_WR_LINES*IncrementW+:IncrementW] = {1'b0, ev_wr_lines};
    increment_next[`HIC_CNT_HOST_ERR*IncrementW+:IncrementW] = {1'b0, ev_host_err};
    increment_next[`HIC_CNT_META_HIT*IncrementW+:IncrementW] = ev_meta_hit;
    increment_next[`HIC_CNT_META_MISS*IncrementW+:IncrementW] = ev_meta_miss;
    increment_next[`HIC_CNT_META_WB*IncrementW+:IncrementW] = {2'b00, ev_meta_wb};
    increment_next[`HIC_CNT_ECC_CORR*IncrementW+:IncrementW] = {2'b00, ev_ecc_corr};
    increment_next[`HIC_CNT_ECC_UNCORR*IncrementW+:IncrementW] = {2'b00, ev_ecc_uncorr};
    increment_next[`HIC_CNT_ZERO_RD*IncrementW+:IncrementW] = ev_zero_rd;
    increment_next[`HIC_CNT_ERR_PAGE*IncrementW+:IncrementW] = ev_err_page;
  end

  // Increments are registered first to keep the 32-bit adders off the unit
  // outputs. A clear drops the increment already registered.
  always @(posedge clk) begin
    if (!rst_n) begin
      increment_reg <= {(Counters * IncrementW) {1'b0}};
    end else begin
      increment_reg <= increment_next;
    end
  end

  genvar counter;
  generate
    for (counter = 0; counter < Counters; counter = counter + 1) begin : g_counter
      always @(posedge clk) begin
        if (!rst_n || counter_clear) begin
          counter_reg[counter] <= {CounterW{1'b0}};
        end else begin
          counter_reg[counter] <= counter_reg[counter] +
              {{(CounterW - IncrementW) {1'b0}}, increment_reg[counter*IncrementW+:IncrementW]};
        end
      end
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Read data and error answer
  // ----------------------------------------------------------------------------
  wire [        WordW-1:0] counter_word = reg_addr[`HIC_APB_ADDR_W-1:2] - CounterBaseWord;
  wire                     sel_counter = (counter_word < CounterCount);
  wire [CounterIndexW-1:0] counter_index = counter_word[CounterIndexW-1:0];
  wire [   `HIC_ERR_W-1:0] head_rec = elog_head[RecordW-1:CycleW];
  wire [       CycleW-1:0] head_cycle = elog_head[CycleW-1:0];
  wire [  `HIC_ADDR_W-1:0] head_addr = head_rec[`HIC_ERR_ADDR];

  reg  [        DataW-1:0] read_data;
  reg                      mapped;

  always @(*) begin
    read_data = {DataW{1'b0}};
    mapped    = 1'b1;
    case (reg_addr)
      `HIC_REG_ID: read_data = `HIC_ID_VALUE;
      `HIC_REG_VERSION: read_data = {15'd0, (FAR_EN != 0), `HIC_VERSION_MAJOR, `HIC_VERSION_MINOR};
      `HIC_REG_CTRL: read_data = {31'd0, enable_reg};
      `HIC_REG_STATUS:
      read_data = {25'd0, st_gap, status_far, st_busy, block_idle, geometry_lock_reg, enable_reg};
      `HIC_REG_HOST_PAGES: read_data = {4'd0, host_pages_reg};
      `HIC_REG_TT_BASE: read_data = {4'd0, tt_base_reg};
      `HIC_REG_CBMP_BASE: read_data = {4'd0, cbmp_base_reg};
      `HIC_REG_FBMP_BASE: read_data = {4'd0, fbmp_base_reg};
      `HIC_REG_MGD_BASE: read_data = {4'd0, mgd_base_reg};
      `HIC_REG_MGD_CHUNKS: read_data = {4'd0, mgd_chunks_reg};
      `HIC_REG_POOL_LIMIT: read_data = {4'd0, geometry_lock_reg ? st_pool_limit : pool_limit_reg};
      `HIC_REG_FAR_BASE: read_data = {4'd0, far_base_reg};
      `HIC_REG_FAR_FRAMES: read_data = {4'd0, far_frames_reg};
      `HIC_REG_ALLOC_TIMEOUT: read_data = alloc_timeout_reg;
      `HIC_REG_CMD_DATA0: read_data = {16'd0, cmd_data0_reg};
      `HIC_REG_CMD_DATA1: read_data = cmd_data1_reg;
      `HIC_REG_CMD_DATA2: read_data = cmd_data2_reg;
      `HIC_REG_CMD_DATA3: read_data = cmd_data3_reg;
      `HIC_REG_CMD_PUSH: read_data = {DataW{1'b0}};
      `HIC_REG_CMD_STATUS: read_data = {23'd0, st_busy, {(8 - QueueCountW) {1'b0}}, cmd_count};
      `HIC_REG_CPL_DATA0: if (!cpl_empty) read_data = cpl_head[DataW-1:0];
      `HIC_REG_CPL_DATA1: if (!cpl_empty) read_data = cpl_head[2*DataW-1:DataW];
      `HIC_REG_CPL_POP: read_data = {DataW{1'b0}};
      `HIC_REG_CPL_STATUS: read_data = {{(DataW - QueueCountW) {1'b0}}, cpl_count};
      `HIC_REG_IRQ_STATUS: read_data = {{(DataW - IrqW) {1'b0}}, irq_status_reg};
      `HIC_REG_IRQ_ENABLE: read_data = {{(DataW - IrqW) {1'b0}}, irq_enable_reg};
      `HIC_REG_ELOG_DATA0:
      if (!elog_empty) begin
        read_data = {
          12'd0,
          head_rec[`HIC_ERR_RESP],
          head_rec[`HIC_ERR_WRITE],
          head_rec[`HIC_ERR_PORT],
          head_rec[`HIC_ERR_ID],
          head_rec[`HIC_ERR_CODE]
        };
      end
      `HIC_REG_ELOG_DATA1: if (!elog_empty) read_data = head_addr[DataW-1:0];
      `HIC_REG_ELOG_DATA2:
      if (!elog_empty) begin
        read_data = {head_rec[`HIC_ERR_INFO], head_addr[`HIC_ADDR_W-1:DataW]};
      end
      `HIC_REG_ELOG_DATA3: if (!elog_empty) read_data = head_cycle;
      `HIC_REG_ELOG_POP: read_data = {DataW{1'b0}};
      `HIC_REG_ELOG_STATUS: read_data = {dropped_reg, 7'd0, overflow_reg, 3'd0, elog_count};
      `HIC_REG_CNT_CTRL: read_data = {DataW{1'b0}};
      default: begin
        if (sel_counter) begin
          read_data = counter_reg[counter_index];
        end else if (policy_read_hit) begin
          read_data = policy_read_data;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  wire apb_error = !mapped || (s_apb_pwrite && sel_geometry && geometry_lock_reg) ||
      (s_apb_pwrite && sel_cmd_push && any_strobe && cmd_full);

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      prdata_reg  <= {DataW{1'b0}};
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg  <= setup;
      prdata_reg  <= (setup && !s_apb_pwrite) ? read_data : {DataW{1'b0}};
      pslverr_reg <= setup && apb_error;
    end
  end

  assign s_apb_pready  = pready_reg && rst_n;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

endmodule
