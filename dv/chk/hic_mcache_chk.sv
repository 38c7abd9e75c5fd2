// ============================================================================
// hic_mcache_chk.sv : bound assertions for the metadata cache
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_chk #(
    parameter integer PARK_DEPTH   = 32,
    parameter integer PARK_MAX_AGE = 50000,
    parameter integer MSHRS        = `HIC_MC_MSHRS,
    parameter integer WBUF         = `HIC_MC_WBUF
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic [              3:0] lq_valid,
    input logic [              3:0] lq_ready,
    input logic [4*`HIC_LINE_W-1:0] lq_line,
    input logic [ 4*`HIC_TAG_W-1:0] lq_tag,

    input logic [            `HIC_MC_BANKS-1:0] dp_valid,
    input logic [`HIC_MC_BANKS*`HIC_LINE_W-1:0] dp_line,
    input logic [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] dp_tag,
    input logic [  `HIC_MC_BANKS*`HIC_LK_W-1:0] dp_kind,
    input logic [  `HIC_MC_BANKS*`HIC_OP_W-1:0] dp_op,
    input logic [            `HIC_MC_BANKS-1:0] dp_miss,
    input logic [            `HIC_MC_BANKS-1:0] dp_full,
    input logic [            `HIC_MC_BANKS-1:0] dp_ready,
    input logic [            `HIC_MC_BANKS-1:0] dw_valid,

    // operation, replay and heat lanes
    input logic [               `HIC_MC_BANKS-1:0] lr_valid,
    input logic [               `HIC_MC_BANKS-1:0] lr_ready,
    input logic [   `HIC_MC_BANKS*`HIC_LINE_W-1:0] lr_line,
    input logic [    `HIC_MC_BANKS*`HIC_TAG_W-1:0] lr_tag,
    input logic [               `HIC_MC_BANKS-1:0] mo_valid,
    input logic [               `HIC_MC_BANKS-1:0] mo_ready,
    input logic [     `HIC_MC_BANKS*`HIC_OP_W-1:0] mo_code,
    input logic [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] mo_page,
    input logic [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] mo_entry,
    input logic [               `HIC_MC_BANKS-1:0] ho_valid,
    input logic [               `HIC_MC_BANKS-1:0] ho_ready,
    input logic [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] ho_page,
    input logic [               `HIC_MC_BANKS-1:0] cq_valid,
    input logic [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] cq_page,
    input logic [               `HIC_MC_BANKS-1:0] fe_valid,
    input logic [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] fe_page,

    // range commands
    input logic                   mc_cmd_valid,
    input logic                   mc_cmd_ready,
    input logic                   mc_cmd_flush,
    input logic [`HIC_PAGE_W-1:0] mc_cmd_page,
    input logic [`HIC_PAGE_W-1:0] mc_cmd_count,
    input logic                   mc_cmd_done,
    input logic                   command_busy,

    input logic                   mr_valid,
    input logic                   mr_ready,
    input logic [`HIC_LINE_W-1:0] mr_addr,
    input logic [`HIC_DSRC_W-1:0] mr_src,
    input logic                   mw_valid,
    input logic                   mw_ready,
    input logic [`HIC_LINE_W-1:0] mw_addr,
    input logic [`HIC_DSRC_W-1:0] mw_src,
    input logic [`HIC_DATA_W-1:0] mw_data,
    input logic [`HIC_STRB_W-1:0] mw_strb,
    input logic                   mrr_valid,
    input logic [`HIC_DSRC_W-1:0] mrr_src,
    input logic                   mbr_valid,
    input logic [`HIC_DSRC_W-1:0] mbr_src,
    input logic                   err_valid,
    input logic [ `HIC_ERR_W-1:0] err_rec,
    input logic                   err_host,

    // internal state
    input logic [$clog2(PARK_DEPTH+1)-1:0] inside_reg,
    input logic [          PARK_DEPTH-1:0] park_occupied,
    input logic [          PARK_DEPTH-1:0] park_waiting,
    input logic [       `HIC_MC_BANKS-1:0] retry_waiting,
    input logic [       `HIC_MC_BANKS-1:0] bank_fresh_held,
    input logic [       `HIC_MC_BANKS-1:0] park_valid,
    input logic [       `HIC_MC_BANKS-1:0] park_slot_valid,

    input logic [               MSHRS-1:0] handler_active,
    input logic [   MSHRS*`HIC_PAGE_W-1:0] handler_page,
    input logic [       `HIC_MC_BANKS-1:0] handler_free_valid,
    input logic [`HIC_MC_BANKS*$clog2(MSHRS)-1:0] handler_free,
    input logic [       `HIC_MC_BANKS-1:0] alloc_valid,
    input logic [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] alloc_page,
    input logic [       `HIC_MC_BANKS-1:0] fill_valid,
    input logic [       `HIC_MC_BANKS-1:0] fill_grant,
    input logic [       $clog2(MSHRS)-1:0] fill_handler,
    input logic [       `HIC_MC_BANKS-1:0] release_valid,

    input logic [            WBUF-1:0] wbuf_active,
    input logic [WBUF*`HIC_PAGE_W-1:0] wbuf_page,
    input logic [           `HIC_MC_BANKS-1:0] wb_valid,
    input logic                                wbuf_free_valid,
    input logic [          `HIC_MC_BANK_W-1:0] wbuf_turn_reg,

    input logic [`HIC_MC_BANKS*`HIC_MC_WAYS-1:0] bank_hit_ways,
    input logic [             `HIC_MC_BANKS-1:0] bank_fill_in_s2,
    input logic [             `HIC_MC_BANKS-1:0] bank_lookup_admit,
    input logic [             `HIC_MC_BANKS-1:0] bank_fill_overwrite,

    input logic [          5:0] err_sources,
    input logic [6*`HIC_ERR_W-1:0] err_records
);

  localparam integer Banks = `HIC_MC_BANKS;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer TagW = `HIC_TAG_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer HandlerW = $clog2(MSHRS);
  localparam integer BufferW = $clog2(WBUF);
  localparam integer SrcW = `HIC_DSRC_W;
  localparam integer Ways = `HIC_MC_WAYS;

  localparam integer CodeW = `HIC_OP_W;
  localparam integer PayloadW = `HIC_PAYLOAD_W;

  // only the bank bits of each dispatched line are checked
  wire unused_line = ^dp_line;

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

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  genvar stream;
  generate
    for (stream = 0; stream < 4; stream = stream + 1) begin : g_lq
      a_lq_hold :
      assert property (lq_valid[stream] && !lq_ready[stream] |=> lq_valid[stream] && $stable(
          lq_line[stream*LineW+:LineW]
      ) && $stable(
          lq_tag[stream*TagW+:TagW]
      ));
    end
  endgenerate

  for (genvar lane = 0; lane < Banks; lane = lane + 1) begin : g_lane_hold
    a_lr_hold :
    assert property (lr_valid[lane] && !lr_ready[lane] |=> lr_valid[lane] && $stable(
        lr_line[lane*LineW+:LineW]
    ) && $stable(
        lr_tag[lane*TagW+:TagW]
    ));

    a_mo_hold :
    assert property (mo_valid[lane] && !mo_ready[lane] |=> mo_valid[lane] && $stable(
        mo_code[lane*CodeW+:CodeW]
    ) && $stable(
        mo_page[lane*PageW+:PageW]
    ) && $stable(
        mo_entry[lane*PayloadW+:PayloadW]
    ));

    a_ho_hold :
    assert property (ho_valid[lane] && !ho_ready[lane] |=> ho_valid[lane] && $stable(
        ho_page[lane*PageW+:PageW]
    ));

    // every lane carries the pages of its own bank
    a_mo_lane_bank :
    assert property (mo_valid[lane] |-> mo_page[lane*PageW+:`HIC_MC_BANK_W] == lane);

    a_ho_lane_bank :
    assert property (ho_valid[lane] |-> ho_page[lane*PageW+:`HIC_MC_BANK_W] == lane);

    a_lr_lane_bank :
    assert property (lr_valid[lane] |->
                     lr_line[lane*LineW+`HIC_LINE_IN_PAGE_W+:`HIC_MC_BANK_W] == lane);

    a_cq_lane_bank :
    assert property (cq_valid[lane] |-> cq_page[lane*PageW+:`HIC_MC_BANK_W] == lane);

    a_fe_lane_bank :
    assert property (fe_valid[lane] |-> fe_page[lane*PageW+:`HIC_MC_BANK_W] == lane);

    // one request a cycle leaves stage 1 of a bank
    a_one_admission :
    assert property ($onehot0({lr_ready[lane], mo_ready[lane], ho_ready[lane]}));

    a_ready_needs_valid :
    assert property ((lr_ready[lane] -> lr_valid[lane]) && (mo_ready[lane] -> mo_valid[lane]) &&
                     (ho_ready[lane] -> ho_valid[lane]));

    // dispatched codes and flags
    a_dp_op_legal :
    assert property (dp_valid[lane] |-> dp_op[lane*CodeW+:CodeW] <= `HIC_OP_HEAT);

    a_dp_miss_op :
    assert property (dp_valid[lane] && dp_miss[lane] |->
                     (dp_op[lane*CodeW+:CodeW] == `HIC_OP_ACQUIRE) ||
                     (dp_op[lane*CodeW+:CodeW] == `HIC_OP_COMMIT));

    a_dp_full_write :
    assert property (dp_valid[lane] && dp_full[lane] |->
                     (dp_op[lane*CodeW+:CodeW] == `HIC_OP_HOST) &&
                     dp_tag[lane*TagW+`HIC_TAG_WRITE]);

    // an entry write names the way of a dispatch that found its entry
    a_dw_after_hit :
    assert property (running && dw_valid[lane] |-> $past(
        dp_valid[lane] && !dp_miss[lane] && (dp_kind[lane*`HIC_LK_W+:`HIC_LK_W] == `HIC_LK_OK) &&
            (dp_op[lane*CodeW+:CodeW] != `HIC_OP_RELEASE)
    ));
  end

  a_cmd_hold :
  assert property (mc_cmd_valid && !mc_cmd_ready |=> mc_cmd_valid && $stable(
      mc_cmd_flush
  ) && $stable(
      mc_cmd_page
  ) && $stable(
      mc_cmd_count
  ));

  a_cmd_done_once :
  assert property (mc_cmd_done |=> !mc_cmd_done);

  a_cmd_done_busy :
  assert property (mc_cmd_done |-> command_busy && !mc_cmd_ready);

  a_cmd_start_busy :
  assert property (mc_cmd_valid && mc_cmd_ready |=> command_busy);

  a_mr_hold :
  assert property (mr_valid && !mr_ready |=> mr_valid && $stable(mr_addr) && $stable(mr_src));

  a_mw_hold :
  assert property (mw_valid && !mw_ready |=> mw_valid && $stable(
      mw_addr
  ) && $stable(
      mw_src
  ) && $stable(
      mw_data
  ) && $stable(
      mw_strb
  ));

  a_mw_strobes :
  assert property (mw_valid |-> (mw_strb == {{32{1'b1}}, {32{1'b0}}}) ||
                   (mw_strb == {{32{1'b0}}, {32{1'b1}}}));

  // source group on top, handler or buffer number zero-padded below it
  a_mr_source :
  assert property (mr_valid |-> mr_src[SrcW-1:SrcW-2] == `HIC_MSRC_MSHR &&
                   32'(mr_src[SrcW-3:0]) < MSHRS);

  a_mw_source :
  assert property (mw_valid |-> mw_src[SrcW-1:SrcW-2] == `HIC_MSRC_WBUF &&
                   32'(mw_src[SrcW-3:0]) < WBUF);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n && reset_held |-> !(|lq_ready) && !(|dp_valid) && !mr_valid &&
                   !mw_valid && !err_valid && !(|lr_ready) && !(|mo_ready) && !(|ho_ready) &&
                   !(|cq_valid) && !(|fe_valid) && !mc_cmd_done);

  // --------------------------------------------------------------------------
  // Responses match an owner
  // --------------------------------------------------------------------------
  a_fill_response_owner :
  assert property (mrr_valid && (mrr_src[SrcW-1:SrcW-2] == `HIC_MSRC_MSHR) |->
                   32'(mrr_src[SrcW-3:0]) < MSHRS && handler_active[mrr_src[HandlerW-1:0]]);

  a_write_response_owner :
  assert property (mbr_valid && (mbr_src[SrcW-1:SrcW-2] == `HIC_MSRC_WBUF) |->
                   32'(mbr_src[SrcW-3:0]) < WBUF && wbuf_active[mbr_src[BufferW-1:0]]);

  a_fill_has_handler :
  assert property (|fill_grant |-> $onehot(
      fill_grant
  ) && |(fill_grant & fill_valid) && handler_active[fill_handler]);

  a_one_release :
  assert property ($onehot0(release_valid));

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  genvar bank;
  genvar other;
  generate
    for (bank = 0; bank < Banks; bank = bank + 1) begin : g_bank
      a_handler_free :
      assert property (alloc_valid[bank] |-> handler_free_valid[bank] &&
                       !handler_active[handler_free[bank*HandlerW+:HandlerW]]);

      for (other = bank + 1; other < Banks; other = other + 1) begin : g_pair
        a_handler_distinct :
        assert property (alloc_valid[bank] && alloc_valid[other] |->
                         handler_free[bank*HandlerW+:HandlerW] !=
                         handler_free[other*HandlerW+:HandlerW]);
      end

      a_wbuf_turn :
      assert property (wb_valid[bank] |-> wbuf_free_valid && (wbuf_turn_reg == bank));

      a_park_slot :
      assert property (park_valid[bank] |-> park_slot_valid[bank]);

      // one tag per set
      a_one_hit_way :
      assert property ($onehot0(bank_hit_ways[bank*Ways+:Ways]));

      // dispatch lanes
      a_dp_lane_bank :
      assert property (dp_valid[bank] |->
                       dp_line[bank*LineW+`HIC_LINE_IN_PAGE_W+:`HIC_MC_BANK_W] == bank);

      a_dp_after_ready :
      assert property (running && $past(running) && dp_valid[bank] |->
                       $past(dp_ready[bank], 2));

      // a fill lands only in the way reserved for it
      a_fill_into_free_way :
      assert property (!bank_fill_overwrite[bank]);

      a_tag_port_free :
      assert property (bank_fill_in_s2[bank] |-> !bank_lookup_admit[bank]);

      // a miss never refetches an entry that is still being written back
      for (other = 0; other < WBUF; other = other + 1) begin : g_wbuf
        a_no_stale_fill :
        assert property (alloc_valid[bank] && wbuf_active[other] |->
                         wbuf_page[other*PageW+:PageW] != alloc_page[bank*PageW+:PageW]);
      end

      // one handler per page
      for (other = 0; other < MSHRS; other = other + 1) begin : g_handler
        a_one_handler_per_page :
        assert property (alloc_valid[bank] && handler_active[other] |->
                         handler_page[other*PageW+:PageW] != alloc_page[bank*PageW+:PageW]);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Error records
  // --------------------------------------------------------------------------
  // Codes that set IRQ_STATUS.ERROR
  function automatic logic raises_error(input logic [7:0] code);
    return (code == `HIC_EC_META_UNC) || (code == `HIC_EC_META_FILL) ||
        (code == `HIC_EC_META_WB) || (code == `HIC_EC_MALFORMED) || (code == `HIC_EC_FAR);
  endfunction

  localparam integer CodeLsb = `HIC_ERR_W - 8;

  logic [5:0] error_sources;

  always_comb begin
    for (int lane = 0; lane < 6; lane++) begin
      error_sources[lane] = err_sources[lane] &&
          raises_error(err_records[lane*`HIC_ERR_W+CodeLsb+:8]);
    end
  end

  // When records meet in one cycle, the one passed on raises ERROR if any of
  // them does, because only passed records reach the interrupt logic.
  a_error_record_kept :
  assert property (|error_sources |=> err_valid && raises_error(err_rec[`HIC_ERR_CODE]));

  a_one_record_a_cycle :
  assert property (|err_sources |=> err_valid);

  c_error_beside_other :
  cover property (|error_sources && (err_sources & ~error_sources) != '0);

  // hic_port turns the ID field of a host record into an AXI ID, so a record
  // without a host request must already hold the zero host fields.
  a_record_without_host :
  assert property (err_valid && !err_host |->
      err_rec[`HIC_ERR_ID] == '0 && !err_rec[`HIC_ERR_PORT] && !err_rec[`HIC_ERR_WRITE]);

  // Only PINNED and META_UNC of the SRAM copy name a host line.
  a_host_record_code :
  assert property (err_valid && err_host |->
      err_rec[`HIC_ERR_CODE] == `HIC_EC_PINNED ||
      (err_rec[`HIC_ERR_CODE] == `HIC_EC_META_UNC && err_rec[0]));

  // --------------------------------------------------------------------------
  // Park buffer
  // --------------------------------------------------------------------------
  // Every request waiting for a wake-up has a fill or a write-back in flight,
  // or a protected fill, whose end will wake it.
  a_wait_has_event :
  assert property ((|park_waiting) || (|retry_waiting) |->
      (|handler_active) || (|wbuf_active) || (|bank_fresh_held));

  a_park_within_inside :
  assert property ($countones(park_occupied) <= inside_reg);

  a_inside_bound :
  assert property (32'(inside_reg) <= PARK_DEPTH);

  genvar slot;
  generate
    for (slot = 0; slot < PARK_DEPTH; slot = slot + 1) begin : g_age
      logic [$clog2(PARK_MAX_AGE+1)-1:0] age;
      always_ff @(posedge clk) begin
        if (!rst_n || !park_occupied[slot] || $rose(park_occupied[slot])) begin
          age <= '0;
        end else if (32'(age) != PARK_MAX_AGE) begin
          age <= age + 1'b1;
        end
      end

      // A slot that is freed and refilled in one cycle restarts its age late,
      // which only loosens the bound slightly.
      a_park_replays :
      assert property (32'(age) < PARK_MAX_AGE);
    end
  endgenerate

endmodule

`ifndef HIC_GLS_MCACHE
bind hic_mcache hic_mcache_chk #(
    .PARK_DEPTH(PARK_DEPTH),
    .MSHRS     (MSHRS),
    .WBUF      (WBUF)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lq_valid           (lq_valid),
    .lq_ready           (lq_ready),
    .lq_line            (lq_line),
    .lq_tag             (lq_tag),
    .dp_valid           (dp_valid),
    .dp_line            (dp_line),
    .dp_tag             (dp_tag),
    .dp_kind            (dp_kind),
    .dp_op              (dp_op),
    .dp_miss            (dp_miss),
    .dp_full            (dp_full),
    .dp_ready           (dp_ready),
    .dw_valid           (dw_valid),
    .lr_valid           (lr_valid),
    .lr_ready           (lr_ready),
    .lr_line            (lr_line),
    .lr_tag             (lr_tag),
    .mo_valid           (mo_valid),
    .mo_ready           (mo_ready),
    .mo_code            (mo_code),
    .mo_page            (mo_page),
    .mo_entry           (mo_entry),
    .ho_valid           (ho_valid),
    .ho_ready           (ho_ready),
    .ho_page            (ho_page),
    .cq_valid           (cq_valid),
    .cq_page            (cq_page),
    .fe_valid           (fe_valid),
    .fe_page            (fe_page),
    .mc_cmd_valid       (mc_cmd_valid),
    .mc_cmd_ready       (mc_cmd_ready),
    .mc_cmd_flush       (mc_cmd_flush),
    .mc_cmd_page        (mc_cmd_page),
    .mc_cmd_count       (mc_cmd_count),
    .mc_cmd_done        (mc_cmd_done),
    .command_busy       (command_busy),
    .mr_valid           (mr_valid),
    .mr_ready           (mr_ready),
    .mr_addr            (mr_addr),
    .mr_src             (mr_src),
    .mw_valid           (mw_valid),
    .mw_ready           (mw_ready),
    .mw_addr            (mw_addr),
    .mw_src             (mw_src),
    .mw_data            (mw_data),
    .mw_strb            (mw_strb),
    .mrr_valid          (mrr_valid),
    .mrr_src            (mrr_src),
    .mbr_valid          (mbr_valid),
    .mbr_src            (mbr_src),
    .err_valid          (err_valid),
    .err_rec            (err_rec),
    .err_host           (err_host),
    .inside_reg         (inside_reg),
    .park_occupied      (park_occupied),
    .park_waiting       (park_waiting),
    .retry_waiting      ({
      g_bank[3].u_bank.retry_valid_reg && !g_bank[3].u_bank.retry_ready_reg,
      g_bank[2].u_bank.retry_valid_reg && !g_bank[2].u_bank.retry_ready_reg,
      g_bank[1].u_bank.retry_valid_reg && !g_bank[1].u_bank.retry_ready_reg,
      g_bank[0].u_bank.retry_valid_reg && !g_bank[0].u_bank.retry_ready_reg
    }),
    .bank_fresh_held    (bank_fresh_held),
    .park_valid         (park_valid),
    .park_slot_valid    (park_slot_valid),
    .handler_active     (handler_active),
    .handler_page       (handler_page),
    .handler_free_valid (handler_free_valid),
    .handler_free       (handler_free),
    .alloc_valid        (alloc_valid),
    .alloc_page         (alloc_page),
    .fill_valid         (fill_valid),
    .fill_grant         (fill_grant),
    .fill_handler       (fill_handler),
    .release_valid      (release_valid),
    .wbuf_active        (wbuf_active),
    .wbuf_page          (wbuf_page),
    .wb_valid           (wb_valid),
    .wbuf_free_valid    (wbuf_free_valid),
    .wbuf_turn_reg      (wbuf_turn_reg),
    .bank_hit_ways      (bank_hit_ways),
    .bank_fill_in_s2    (bank_fill_in_s2),
    .bank_lookup_admit  (bank_lookup_admit),
    .bank_fill_overwrite(bank_fill_overwrite),
    .err_sources        (err_sources),
    .err_records        (err_records)
);
`endif
