// ============================================================================
// hic_lock_chk.sv : dispatch outcome and error lane checks
// ============================================================================

`include "hic_defs.vh"

module hic_lock_chk #(
    parameter integer ERR_DROP_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [               `HIC_MC_BANKS-1:0] dp_valid,
    input wire [    `HIC_MC_BANKS*`HIC_TAG_W-1:0] dp_tag,
    input wire [   `HIC_MC_BANKS*`HIC_LINE_W-1:0] dp_line,
    input wire [     `HIC_MC_BANKS*`HIC_LK_W-1:0] dp_kind,
    input wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dp_entry,
    input wire [               `HIC_MC_BANKS-1:0] dp_ready,

    input wire [            `HIC_MC_BANKS-1:0] dq_valid,
    input wire [            `HIC_MC_BANKS-1:0] dq_write,
    input wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] dq_addr,
    input wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] dq_tag,
    input wire [            `HIC_MC_BANKS-1:0] dq_ready,

    input wire [           `HIC_MC_BANKS-1:0] pc_valid,
    input wire [`HIC_MC_BANKS*`HIC_TAG_W-1:0] pc_tag,
    input wire [         2*`HIC_MC_BANKS-1:0] pc_resp,
    input wire [           `HIC_MC_BANKS-1:0] pc_zero,

    input wire [`HIC_PAGE_W-1:0] cfg_mgd_base,

    input wire                    err_valid,
    input wire [  `HIC_ERR_W-1:0] err_rec,
    input wire [  ERR_DROP_W-1:0] err_drop,
    input wire [`HIC_MC_BANK_W:0] ev_zero_rd,
    input wire [`HIC_MC_BANK_W:0] ev_err_page
);

  localparam int Lanes = `HIC_MC_BANKS;
  localparam int Admission = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Reference decode
  // ----------------------------------------------------------------------------
  logic [Lanes-1:0] expect_demand;
  logic [Lanes-1:0] expect_zero;
  logic [Lanes-1:0] expect_not_impl;
  logic [Lanes-1:0] expect_page_error;
  logic [Lanes*`HIC_LINE_W-1:0] expect_addr;
  logic [`HIC_ADDR_W-1:0] expect_host_addr;
  logic [`HIC_TAG_W-1:0] expect_tag;
  logic [`HIC_STATE_W-1:0] expect_state;

  always_comb begin
    expect_host_addr = '0;
    expect_tag = '0;
    expect_state = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [`HIC_PAYLOAD_W-1:0] entry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic ok;
      logic write;
      logic [`HIC_STATE_W-1:0] state;
      entry = dp_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W];
      ok = dp_valid[lane] && (dp_kind[lane*`HIC_LK_W+:`HIC_LK_W] == `HIC_LK_OK);
      write = dp_tag[lane*`HIC_TAG_W+`HIC_TAG_WRITE];
      state = entry[`HIC_E_STATE];
      expect_demand[lane] = ok && (state == `HIC_ST_NEAR);
      expect_zero[lane] = ok && (state == `HIC_ST_ZERO) && !write;
      expect_not_impl[lane] = ok && ((state == `HIC_ST_ZERO && write) ||
                                     state == `HIC_ST_COMP || state == `HIC_ST_FAR);
      expect_page_error[lane] = ok && (state > `HIC_ST_FAR);
      expect_addr[lane*`HIC_LINE_W+:`HIC_LINE_W] = {
        entry[`HIC_E_SLOT0] + cfg_mgd_base, dp_line[lane*`HIC_LINE_W+:`HIC_LINE_IN_PAGE_W]
      };
      if (expect_not_impl[lane]) begin
        expect_host_addr = {dp_line[lane*`HIC_LINE_W+:`HIC_LINE_W], 6'd0};
        expect_tag = dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W];
        expect_state = state;
      end
    end
  end

  // Reset history must be known before the first clock edge, so these two
  // testbench flags start from a declared value.
  /* verilator lint_off PROCASSINIT */
  logic                         running = 1'b0;
  logic                         was_reset = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // expectations one cycle on, beside the registered outputs
  logic [            Lanes-1:0] was_valid;
  logic [            Lanes-1:0] was_demand;
  logic [            Lanes-1:0] was_zero;
  logic [            Lanes-1:0] was_not_impl;
  logic [            Lanes-1:0] was_page_error;
  logic [Lanes*`HIC_LINE_W-1:0] was_addr;
  logic [ Lanes*`HIC_TAG_W-1:0] was_tag;
  logic [      `HIC_ADDR_W-1:0] was_host_addr;
  logic [       `HIC_TAG_W-1:0] was_record_tag;
  logic [     `HIC_STATE_W-1:0] was_record_state;

  always_ff @(posedge clk) begin
    running          <= rst_n;
    was_reset        <= !rst_n;
    was_valid        <= dp_valid;
    was_demand       <= expect_demand;
    was_zero         <= expect_zero;
    was_not_impl     <= expect_not_impl;
    was_page_error   <= expect_page_error;
    was_addr         <= expect_addr;
    was_tag          <= dp_tag;
    was_host_addr    <= expect_host_addr;
    was_record_tag   <= expect_tag;
    was_record_state <= expect_state;
  end

  // ----------------------------------------------------------------------------
  // Per-lane outcome
  // ----------------------------------------------------------------------------
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    wire [`HIC_TAG_W-1:0] tag = was_tag[lane*`HIC_TAG_W+:`HIC_TAG_W];
    wire [1:0] resp = pc_resp[lane*2+:2];
    int unsigned issued_without_room;

    always_ff @(posedge clk) begin
      if (!rst_n || dq_ready[lane]) begin
        issued_without_room <= 0;
      end else begin
        issued_without_room <= issued_without_room + 32'(dq_valid[lane]);
      end
    end

    one_outcome :
    assert property (running |-> (dq_valid[lane] || pc_valid[lane]) == was_valid[lane]);
    outcome_exclusive :
    assert property (!(dq_valid[lane] && pc_valid[lane]));
    ready_follows_queue :
    assert property (dp_ready[lane] == dq_ready[lane]);
    demand_near_only :
    assert property (dq_valid[lane] |-> was_demand[lane]);
    demand_addr :
    assert property (dq_valid[lane] |->
        dq_addr[lane*`HIC_LINE_W+:`HIC_LINE_W] == was_addr[lane*`HIC_LINE_W+:`HIC_LINE_W]);
    demand_tag :
    assert property (dq_valid[lane] |->
        dq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] == tag && dq_write[lane] == tag[`HIC_TAG_WRITE]);
    completion_tag :
    assert property (pc_valid[lane] |-> pc_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] == tag);
    zero_read_okay :
    assert property (pc_valid[lane] && was_zero[lane] |-> pc_zero[lane] && resp == `HIC_RESP_OKAY);
    other_slverr :
    assert property (pc_valid[lane] && !was_zero[lane] |->
        !pc_zero[lane] && resp == `HIC_RESP_SLVERR);
    // hic_arb promises room for four dispatches after it last showed ready
    admission_bound :
    assert property (!dq_ready[lane] |-> issued_without_room + 32'(dq_valid[lane]) <= Admission);
  end

  // ----------------------------------------------------------------------------
  // Error lane and events
  // ----------------------------------------------------------------------------
  function automatic int expected_drops(int records);
    int extra;
    int limit;
    extra = (records > 0) ? records - 1 : 0;
    limit = (1 << ERR_DROP_W) - 1;
    return (extra > limit) ? limit : extra;
  endfunction

  wire [23:0] record_info = 24'(was_record_state);

  record_present :
  assert property (running |-> err_valid == (was_not_impl != '0));
  drops_counted :
  assert property (running |-> 32'(err_drop) == expected_drops($countones(was_not_impl)));
  record_lowest_lane :
  assert property (err_valid |->
      err_rec[`HIC_ERR_ADDR] == was_host_addr && err_rec[`HIC_ERR_INFO] == record_info &&
      err_rec[`HIC_ERR_PORT] == was_record_tag[`HIC_TAG_PORT] &&
      err_rec[`HIC_ERR_WRITE] == was_record_tag[`HIC_TAG_WRITE]);
  record_code :
  assert property (err_valid |->
      err_rec[`HIC_ERR_CODE] == `HIC_EC_NOT_IMPL && err_rec[`HIC_ERR_RESP] == `HIC_RESP_SLVERR &&
      err_rec[`HIC_ERR_ID] == '0);
  drop_needs_record :
  assert property (err_drop != '0 |-> err_valid);
  zero_count :
  assert property (running |-> 32'(ev_zero_rd) == $countones(was_zero));
  error_page_count :
  assert property (running |-> 32'(ev_err_page) == $countones(was_page_error));

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  quiet_after_reset :
  assert property (disable iff (1'b0) was_reset |-> dq_valid == '0 && pc_valid == '0 && !err_valid);

endmodule

bind hic_lock hic_lock_chk #(
    .ERR_DROP_W(ERR_DROP_W)
) u_hic_lock_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dp_valid    (dp_valid),
    .dp_tag      (dp_tag),
    .dp_line     (dp_line),
    .dp_kind     (dp_kind),
    .dp_entry    (dp_entry),
    .dp_ready    (dp_ready),
    .dq_valid    (dq_valid),
    .dq_write    (dq_write),
    .dq_addr     (dq_addr),
    .dq_tag      (dq_tag),
    .dq_ready    (dq_ready),
    .pc_valid    (pc_valid),
    .pc_tag      (pc_tag),
    .pc_resp     (pc_resp),
    .pc_zero     (pc_zero),
    .cfg_mgd_base(cfg_mgd_base),
    .err_valid   (err_valid),
    .err_rec     (err_rec),
    .err_drop    (err_drop),
    .ev_zero_rd  (ev_zero_rd),
    .ev_err_page (ev_err_page)
);
