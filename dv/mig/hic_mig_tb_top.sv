// ============================================================================
// hic_mig_tb_top.sv : migration engine smoke testbench
// ============================================================================

`include "hic_defs.vh"

module hic_mig_tb_top;

  localparam int Lanes = `HIC_MC_BANKS;
  localparam int EntryW = `HIC_PAYLOAD_W;
  localparam int DataW = `HIC_DATA_W;
  localparam logic [27:0] MgdBase = 28'h100;
  localparam int Timeout = 40000;

  bit clk = 1'b0;
  bit rst_n = 1'b0;
  always #500 clk = !clk;

  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  // ----------------------------------------------------------------------------
  // Design ports
  // ----------------------------------------------------------------------------
  logic [Lanes-1:0] mo_valid, mo_ready;
  logic [Lanes*3-1:0] mo_code;
  logic [Lanes*28-1:0] mo_page;
  logic [Lanes*5-1:0] mo_ctx;
  logic [Lanes*4-1:0] mo_kind;
  logic [Lanes*EntryW-1:0] mo_entry;
  logic [Lanes-1:0] mres_valid = '0;
  logic [Lanes*5-1:0] mres_ctx = '0;
  logic [Lanes*3-1:0] mres_code = '0;
  logic [Lanes*3-1:0] mres_status = '0;
  logic [Lanes*EntryW-1:0] mres_entry = '0;
  logic [Lanes-1:0] fe_valid = '0;
  logic [Lanes*28-1:0] fe_page = '0;
  logic [Lanes-1:0] wf_valid = '0;
  logic ps_valid = 0, ps_trig = 0;
  logic [4:0] ps_ctx = 0;
  logic [3:0] ps_kind = 0;
  logic [27:0] ps_page = 0, ps_frame = 0;
  logic [EntryW-1:0] ps_entry = '0;
  logic [7:0] ps_tag = 0;
  logic [5:0] ps_line = 0;
  logic dj_valid = 0, dj_ready;
  logic [27:0] dj_page = 0;
  logic [EntryW-1:0] dj_entry = '0;
  logic [7:0] dj_tag = 0;
  logic [5:0] dj_line = 0;
  logic fr_valid, fr_ready = 0;
  logic [7:0] fr_tag;
  logic [DataW-1:0] fr_data;
  logic [1:0] fr_resp;
  logic lc_valid, lc_ready = 1, lc_redo;
  logic [4:0] lc_ctx;
  logic [5:0] lc_line;
  logic lcr_valid = 0, lcr_go = 0;
  logic [4:0] lcr_ctx = 0;
  logic [5:0] lcr_line = 0;
  logic ld_valid, ld_ok;
  logic [4:0] ld_ctx;
  logic [5:0] ld_line;
  logic gp_req;
  logic [3:0] gp_count = 0;
  bit         grace_hold = 0;
  logic gp_frame_req;
  logic [3:0] gp_frame_count = 0;
  logic frame_recover;
  logic gr_valid, gr_ready = 0;
  logic [33:0] gr_addr;
  logic [5:0] gr_slot;
  logic grr_valid = 0;
  logic [5:0] grr_slot = 0;
  logic [DataW-1:0] grr_data = '0;
  logic [1:0] grr_resp = 0;
  logic gw_valid, gw_ready = 0;
  logic [33:0] gw_addr;
  logic [5:0] gw_slot;
  logic [DataW-1:0] gw_data;
  logic [63:0] gw_strb;
  logic gbr_valid = 0;
  logic [5:0] gbr_slot = 0;
  logic [1:0] gbr_resp = 0;
  logic cj_valid, cj_ready = 0, ci_valid, ci_ready = 0, co_valid = 0, co_ready;
  logic [4:0] cj_ctx, ci_ctx, co_ctx = 0, cs_ctx = 0, cx_ctx;
  logic [DataW-1:0] ci_data, co_data = '0;
  logic [5:0] co_index = 0;
  logic cs_valid = 0, cx_valid;
  logic [ 1:0] cs_status = 0;
  logic [11:0] cs_length = 0;
  logic xj_valid, xj_ready = 0, xj_demand, xi_valid, xi_ready = 0, xo_valid = 0, xo_ready;
  logic [5:0] xj_job, xi_job, xo_job = 0, xs_job = 0;
  logic [11:0] xj_length;
  logic [DataW-1:0] xi_data, xo_data = '0;
  logic [5:0] xo_line = 0;
  logic xs_valid = 0, xs_ok = 0;
  logic [2:0] xs_reason = 0;
  logic aq_valid, aq_ready = 1, aq_walker, ar_valid = 0, ar_ok = 0, af_valid, af_ready = 1;
  logic [1:0] aq_pool, ar_pool = 0, af_pool;
  logic [27:0] ar_index = 0, af_index;
  logic ab_valid, ax_valid, mc_cmd_valid, mc_cmd_flush, cmd_ready, cpl_valid, st_busy, st_gap;
  logic [1:0] ab_pool, al_op, st_far;
  logic [27:0] ab_bound, ax_first, ax_count, st_pool_limit, mc_cmd_page, mc_cmd_count;
  logic [63:0] cpl_rec;
  logic wm_valid;
  logic [33:0] wm_addr;
  logic [5:0] wm_src;
  logic hc_demote_valid = 0, hc_demote_ready;
  logic [27:0] hc_demote_page = 0;
  logic hc_promote_valid = 0, hc_promote_ready;
  logic [27:0] hc_promote_page = 0;
  logic cfg_enable = 1;
  logic fq_valid, fq_write, fqr_ready;
  logic [33:0] fq_addr;
  logic [5:0] fq_slot;
  logic [DataW-1:0] fq_data;
  logic err_valid;
  logic [`HIC_ERR_W-1:0] err_rec;
  logic [2:0] err_drop;
  logic mig_idle;
  logic cmd_valid = 0;
  logic [`HIC_CMD_REC_W-1:0] cmd_rec = '0;
  logic mc_cmd_done = 0;
  logic wmr_valid = 0;
  logic [5:0] wmr_src = '0;
  logic [DataW-1:0] wmr_data = '0;
  logic [3:0] dis_valid;
  logic [4*28-1:0] dis_first, dis_count;
  logic ini_valid;
  logic [27:0] ini_first, ini_count;
  logic [27:0] al_reserve;
  logic [`HIC_LK_ENTRIES-1:0] ctx_active;

  hic_mig #(
      .FAR_EN(0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mo_valid(mo_valid),
      .mo_ready(mo_ready),
      .mo_code(mo_code),
      .mo_page(mo_page),
      .mo_ctx(mo_ctx),
      .mo_kind(mo_kind),
      .mo_entry(mo_entry),
      .mres_valid(mres_valid),
      .mres_ctx(mres_ctx),
      .mres_code(mres_code),
      .mres_status(mres_status),
      .mres_entry(mres_entry),
      .fe_valid(fe_valid),
      .fe_page(fe_page),
      .wf_valid(wf_valid),
      .ps_valid(ps_valid),
      .ps_ctx(ps_ctx),
      .ps_kind(ps_kind),
      .ps_page(ps_page),
      .ps_entry(ps_entry),
      .ps_frame(ps_frame),
      .ps_trig(ps_trig),
      .ps_tag(ps_tag),
      .ps_line(ps_line),
      .demand_open(),
      .ctx_active(ctx_active),
      .dj_valid(dj_valid),
      .dj_ready(dj_ready),
      .dj_page(dj_page),
      .dj_entry(dj_entry),
      .dj_tag(dj_tag),
      .dj_line(dj_line),
      .fr_valid(fr_valid),
      .fr_ready(fr_ready),
      .fr_tag(fr_tag),
      .fr_data(fr_data),
      .fr_resp(fr_resp),
      .lc_valid(lc_valid),
      .lc_ready(lc_ready),
      .lc_ctx(lc_ctx),
      .lc_line(lc_line),
      .lc_redo(lc_redo),
      .lcr_valid(lcr_valid),
      .lcr_ctx(lcr_ctx),
      .lcr_line(lcr_line),
      .lcr_go(lcr_go),
      .ld_valid(ld_valid),
      .ld_ctx(ld_ctx),
      .ld_line(ld_line),
      .ld_ok(ld_ok),
      .ctx_waited('0),
      .gp_req(gp_req),
      .gp_count(gp_count),
      .gp_frame_req(gp_frame_req),
      .gp_frame_count(gp_frame_count),
      .gr_valid(gr_valid),
      .gr_ready(gr_ready),
      .gr_addr(gr_addr),
      .gr_slot(gr_slot),
      .grr_valid(grr_valid),
      .grr_slot(grr_slot),
      .grr_data(grr_data),
      .grr_resp(grr_resp),
      .gw_valid(gw_valid),
      .gw_ready(gw_ready),
      .gw_addr(gw_addr),
      .gw_slot(gw_slot),
      .gw_data(gw_data),
      .gw_strb(gw_strb),
      .gbr_valid(gbr_valid),
      .gbr_slot(gbr_slot),
      .gbr_resp(gbr_resp),
      .cj_valid(cj_valid),
      .cj_ready(cj_ready),
      .cj_ctx(cj_ctx),
      .ci_valid(ci_valid),
      .ci_ready(ci_ready),
      .ci_ctx(ci_ctx),
      .ci_data(ci_data),
      .co_valid(co_valid),
      .co_ready(co_ready),
      .co_ctx(co_ctx),
      .co_index(co_index),
      .co_data(co_data),
      .cs_valid(cs_valid),
      .cs_ctx(cs_ctx),
      .cs_status(cs_status),
      .cs_length(cs_length),
      .cx_valid(cx_valid),
      .cx_ctx(cx_ctx),
      .xj_valid(xj_valid),
      .xj_ready(xj_ready),
      .xj_job(xj_job),
      .xj_length(xj_length),
      .xj_demand(xj_demand),
      .xj_spare(xj_ready),
      .xj_urgent(),
      .xi_valid(xi_valid),
      .xi_ready(xi_ready),
      .xi_job(xi_job),
      .xi_data(xi_data),
      .xo_valid(xo_valid),
      .xo_ready(xo_ready),
      .xo_job(xo_job),
      .xo_line(xo_line),
      .xo_data(xo_data),
      .xs_valid(xs_valid),
      .xs_job(xs_job),
      .xs_ok(xs_ok),
      .xs_reason(xs_reason),
      .aq_valid(aq_valid),
      .aq_ready(aq_ready),
      .aq_pool(aq_pool),
      .aq_walker(aq_walker),
      .ar_valid(ar_valid),
      .ar_pool(ar_pool),
      .ar_ok(ar_ok),
      .ar_index(ar_index),
      .af_valid(af_valid),
      .af_ready(af_ready),
      .af_pool(af_pool),
      .af_index(af_index),
      .ab_valid(ab_valid),
      .ab_ready(1'b1),
      .ab_pool(ab_pool),
      .ab_bound(ab_bound),
      .ax_valid(ax_valid),
      .ax_first(ax_first),
      .ax_count(ax_count),
      .al_op(al_op),
      .al_busy(1'b0),
      .al_frames(28'd1000),
      .al_reserve(al_reserve),
      .frame_recover(frame_recover),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_rec(cmd_rec),
      .cpl_valid(cpl_valid),
      .cpl_ready(1'b1),
      .cpl_rec(cpl_rec),
      .st_busy(st_busy),
      .st_pool_limit(st_pool_limit),
      .st_gap(st_gap),
      .st_far(st_far),
      .mig_idle(mig_idle),
      .dis_valid(dis_valid),
      .dis_first(dis_first),
      .dis_count(dis_count),
      .ini_valid(ini_valid),
      .ini_first(ini_first),
      .ini_count(ini_count),
      .mc_cmd_valid(mc_cmd_valid),
      .mc_cmd_ready(1'b1),
      .mc_cmd_flush(mc_cmd_flush),
      .mc_cmd_page(mc_cmd_page),
      .mc_cmd_count(mc_cmd_count),
      .mc_cmd_done(mc_cmd_done),
      .mc_cmd_status(2'd0),
      .mc_cmd_result(28'd0),
      .wm_valid(wm_valid),
      .wm_ready(1'b1),
      .wm_addr(wm_addr),
      .wm_src(wm_src),
      .wmr_valid(wmr_valid),
      .wmr_src(wmr_src),
      .wmr_data(wmr_data),
      .wmr_resp(2'd0),
      .hc_demote_valid(hc_demote_valid),
      .hc_demote_ready(hc_demote_ready),
      .hc_demote_page(hc_demote_page),
      .hc_promote_valid(hc_promote_valid),
      .hc_promote_ready(hc_promote_ready),
      .hc_promote_page(hc_promote_page),
      .pol_demote_budget(16'd100),
      .pol_frame_low_wm(28'd4),
      .pol_frame_high_wm(28'd8),
      .pol_en(4'b0011),
      .pol_demote_th(8'd255),
      .epoch_low(8'd0),
      .epoch_tick(1'b0),
      .cfg_enable(cfg_enable),
      .cfg_host_pages(28'h1000),
      .cfg_tt_base(28'h10),
      .cfg_mgd_base(MgdBase),
      .cfg_mgd_chunks(28'h10000),
      .cfg_pool_limit(28'h4000),
      .cfg_far_frames(28'd0),
      .cfg_far_online(1'b0),
      .fq_valid(fq_valid),
      .fq_ready(1'b0),
      .fq_write(fq_write),
      .fq_addr(fq_addr),
      .fq_slot(fq_slot),
      .fq_data(fq_data),
      .fqr_valid(1'b0),
      .fqr_ready(fqr_ready),
      .fqr_slot(6'd0),
      .fqr_data('0),
      .fqr_resp(2'd0),
      .fqb_valid(1'b0),
      .fqb_slot(6'd0),
      .fqb_resp(2'd0),
      .err_valid(err_valid),
      .err_rec(err_rec),
      .err_drop(err_drop)
  );

  // ----------------------------------------------------------------------------
  // Data patterns of the reference
  // ----------------------------------------------------------------------------
  function automatic logic [DataW-1:0] page_line(int pseed, int k);
    for (int w = 0; w < 16; w++) begin
      page_line[w*32+:32] = (pseed * 32'h01000193) ^ ((k * 16 + w) * 32'h9E3779B9);
    end
  endfunction

  // line li of a block: word 0 of line 0 carries the seed of its page
  function automatic logic [DataW-1:0] block_line(int pseed, int li);
    for (int w = 0; w < 16; w++) begin
      block_line[w*32+:32] = pseed ^ ((li * 16 + w) * 32'h85EBCA6B);
    end
    if (li == 0) block_line[31:0] = pseed;
  endfunction

  function automatic logic [DataW-1:0] comp_line(int pseed, int k);
    comp_line = ~page_line(pseed, k);
  endfunction

  function automatic logic [33:0] chunk_line(int chunk, int k);
    chunk_line = {MgdBase, 6'd0} + chunk * 8 + k;
  endfunction

  function automatic logic [33:0] frame_line(int frame, int k);
    frame_line = {MgdBase, 6'd0} + frame * 64 + k;
  endfunction

  function automatic logic [EntryW-1:0] comp_entry(int length, int c0, int c1);
    comp_entry = '0;
    comp_entry[2:0] = `HIC_ST_COMP;
    comp_entry[15:4] = length;
    comp_entry[32+:28] = c0;
    comp_entry[60+:28] = c1;
  endfunction

  function automatic logic [EntryW-1:0] near_entry(int frame);
    near_entry = '0;
    near_entry[2:0] = `HIC_ST_NEAR;
    near_entry[32+:28] = frame;
  endfunction

  // ----------------------------------------------------------------------------
  // Memory and migration class model
  // ----------------------------------------------------------------------------
  logic [DataW-1:0] mem[logic [33:0]];
  typedef struct {
    longint due;
    logic [5:0] slot;
    logic [DataW-1:0] data;
    logic [1:0] resp;
    bit write;
  } pend_t;
  pend_t pend[$];
  int latency_min = 4;
  int latency_span = 12;
  int line_reads = 0;
  bit fr_always = 0;
  logic [33:0] fail_addr = '1;
  int fail_left = 0;
  int reads_of_fail = 0;

  always @(posedge clk) begin
    grr_valid <= 0;
    gbr_valid <= 0;
    if (rst_n) begin
      if (gr_valid && gr_ready) begin
        pend_t p;
        line_reads++;
        p.due   = cycle + latency_min + $urandom_range(latency_span);
        p.slot  = gr_slot;
        p.data  = mem.exists(gr_addr) ? mem[gr_addr] : '0;
        p.write = 0;
        p.resp  = `HIC_RESP_OKAY;
        if (gr_addr == fail_addr) begin
          reads_of_fail++;
          if (fail_left > 0) begin
            p.resp = `HIC_RESP_SLVERR;
            fail_left--;
          end
        end
        pend.push_back(p);
      end
      if (gw_valid && gw_ready) begin
        pend_t p;
        mem[gw_addr] = gw_data;
        p.due = cycle + latency_min + $urandom_range(latency_span);
        p.slot = gw_slot;
        p.write = 1;
        p.resp = `HIC_RESP_OKAY;
        pend.push_back(p);
      end
      begin
        automatic bit done_rd = 0;
        automatic bit done_wr = 0;
        for (int i = 0; i < pend.size(); i++) begin
          if (pend[i].due <= cycle) begin
            if (!pend[i].write && !done_rd) begin
              grr_valid <= 1;
              grr_slot  <= pend[i].slot;
              grr_data  <= pend[i].data;
              grr_resp  <= pend[i].resp;
              done_rd = 1;
              pend.delete(i);
              i--;
            end else if (pend[i].write && !done_wr) begin
              gbr_valid <= 1;
              gbr_slot  <= pend[i].slot;
              gbr_resp  <= 0;
              done_wr = 1;
              pend.delete(i);
              i--;
            end
          end
        end
      end
    end
    gr_ready <= ($urandom_range(3) != 0);
    gw_ready <= ($urandom_range(3) != 0);
    fr_ready <= fr_always || ($urandom_range(3) != 0);
  end

  // ----------------------------------------------------------------------------
  // Walker table reads and cache range commands
  // ----------------------------------------------------------------------------
  // Entries are encoded here from the specification's SECDED code, not by the
  // design's encoder.
  function automatic logic [63:0] secded_encode(logic [56:0] data);
    logic [63:0] word;
    int k;
    word = '0;
    k = 0;
    for (int position = 1; position < 64; position++) begin
      if ((position & (position - 1)) != 0) begin
        word[position] = data[k];
        k++;
      end
    end
    for (int j = 0; j < 6; j++) begin
      bit parity;
      parity = 1'b0;
      for (int position = 1; position < 64; position++) begin
        if ((position & (position - 1)) != 0 && ((position >> j) & 1) != 0)
          parity ^= word[position];
      end
      word[1<<j] = parity;
    end
    word[0] = ^word[63:1];
    return word;
  endfunction

  function automatic logic [255:0] entry_encode(logic [EntryW-1:0] payload);
    logic [255:0] entry;
    for (int w = 0; w < 4; w++) entry[w*64+:64] = secded_encode(payload[w*57+:57]);
    return entry;
  endfunction

  typedef struct {
    longint due;
    logic [5:0] src;
    int line;
  } wread_t;
  wread_t wreads[$];
  int wm_hold = 10;

  // An entry that changes in the cycle the walk reads its line, as a cached
  // entry does when its DRAM copy is older
  int swap_page = -1;
  logic [EntryW-1:0] swap_entry;

  always @(posedge clk) begin
    wmr_valid   <= 0;
    mc_cmd_done <= rst_n && mc_cmd_valid;
    if (rst_n && wm_valid) begin
      wread_t w;
      w.due  = cycle + wm_hold;
      w.src  = wm_src;
      w.line = wm_addr - (34'h10 << 6);
      wreads.push_back(w);
    end
    if (rst_n && wreads.size() != 0 && wreads[0].due <= cycle) begin
      automatic int even = 2 * wreads[0].line;
      wmr_valid <= 1;
      wmr_src   <= wreads[0].src;
      wmr_data  <= {
        entry_encode(tt.exists(even + 1) ? tt[even+1] : '0),
        entry_encode(tt.exists(even) ? tt[even] : '0)
      };
      if (swap_page >= 0 && (swap_page == even || swap_page == even + 1)) begin
        tt[swap_page] = swap_entry;
        swap_page = -1;
      end
      void'(wreads.pop_front());
    end
  end

  // ----------------------------------------------------------------------------
  // Bank operations and translation table
  // ----------------------------------------------------------------------------
  logic [EntryW-1:0] tt[int];
  bit locked[int];
  typedef struct {
    longint due;
    logic [4:0] ctx;
    logic [2:0] code;
    logic [2:0] status;
    logic [EntryW-1:0] entry;
  } res_t;
  res_t resq[Lanes][$];

  int miss_left = 0;
  int pin_left = 0;
  int commit_misses = 0;
  int wait_left = 0;
  bit wait_window = 0;
  int commits_seen = 0;
  int releases_seen = 0;
  int demote_acquires = 0;
  longint wf_due = -1;
  int wf_bank = 0;
  int locked_results = 0;
  int demote_ctx = -1;
  int notice_ctx = -1;
  bit demote_aborted[int];
  localparam logic [2:0] OsLocked = 3'd6;
  // banks that take no operation while set
  logic [Lanes-1:0] mo_hold = '0;
  // lock entries held, by context, for the lock table's choice of a spare
  bit ctx_locked[int];
  longint fill_due = -1;
  int fill_page = 0;

  always @(posedge clk) begin
    wf_valid <= '0;
    if (rst_n && wf_due >= 0 && cycle >= wf_due) begin
      wf_valid[wf_bank] <= 1'b1;
      wf_due = -1;
    end
  end

  always @(posedge clk) begin
    fe_valid <= '0;
    if (rst_n && fill_due >= 0 && cycle >= fill_due) begin
      fe_valid[fill_page%Lanes] <= 1'b1;
      fe_page[(fill_page%Lanes)*28+:28] <= fill_page;
      fill_due = -1;
    end
  end

  always @(posedge clk) begin
    mres_valid <= '0;
    for (int l = 0; l < Lanes; l++) begin
      mo_ready[l] <= !mo_hold[l] && ($urandom_range(4) != 0);
      if (rst_n && mo_valid[l] && mo_ready[l]) begin
        res_t r;
        automatic int pg = mo_page[l*28+:28];
        r.due = cycle + 3;
        r.ctx = mo_ctx[l*5+:5];
        r.code = mo_code[l*3+:3];
        r.entry = tt.exists(pg) ? tt[pg] : '0;
        r.status = `HIC_OS_OK;
        if (r.code == `HIC_OP_ACQUIRE) begin
          if (locked.exists(pg)) begin
            r.status = OsLocked;
            locked_results++;
          end else if (mo_kind[l*4+:4] == `HIC_MK_DEMOTE && r.entry[2:0] != `HIC_ST_NEAR) begin
            r.status = `HIC_OS_CHANGED;
          end else begin
            locked[pg] = 1;
            ctx_locked[r.ctx] = 1;
            if (mo_kind[l*4+:4] == `HIC_MK_DEMOTE) demote_ctx = r.ctx;
          end
        end
        if (r.code == `HIC_OP_ACQUIRE && mo_kind[l*4+:4] == `HIC_MK_DEMOTE) demote_acquires++;
        if (r.code == `HIC_OP_COMMIT) commits_seen++;
        if (r.code == `HIC_OP_RELEASE) releases_seen++;
        if (r.code == `HIC_OP_ACQUIRE) begin
          // answered above
        end else if (r.code == `HIC_OP_COMMIT && wait_left > 0) begin
          // The set is all pinned and a host write reached the frame, so the
          // lock is kept and nothing is written (HIC-MD-10). The window case
          // frees a way before the result arrives.
          wait_left--;
          r.status = `HIC_OS_WAIT;
          if (wait_window) begin
            wf_due  = cycle + 1;
            wf_bank = pg % Lanes;
          end
        end else if (r.code == `HIC_OP_COMMIT && miss_left > 0) begin
          // the entry was evicted: its fill is written some cycles later
          miss_left--;
          r.status  = `HIC_OS_MISS;
          fill_due  = cycle + 30;
          fill_page = pg;
          commit_misses++;
        end else if (r.code == `HIC_OP_COMMIT && pin_left > 0) begin
          // pinned entry: nothing done and the lock is kept
          pin_left--;
          r.status = `HIC_OS_PINNED;
        end else if (r.code == `HIC_OP_COMMIT &&
                     mo_kind[l*4+:4] inside {`HIC_MK_PROMOTE, `HIC_MK_PROMOTE_ZERO} &&
                     mo_entry[l*EntryW+:3] == `HIC_ST_ERROR) begin
          // no host write reaches a frame here, so a failed promote aborts
          // and the page keeps its entry (HIC-MIG-08)
          r.status = `HIC_OS_ABORT;
          locked.delete(pg);
          ctx_locked.delete(r.ctx);
        end else if (r.code == `HIC_OP_COMMIT && mo_kind[l*4+:4] == `HIC_MK_FENCED_PROMOTE) begin
          // a promote into a fenced frame that no host write reached aborts
          r.status = `HIC_OS_ABORT;
          locked.delete(pg);
          ctx_locked.delete(r.ctx);
        end else if (r.code == `HIC_OP_COMMIT && mo_kind[l*4+:4] == `HIC_MK_DEMOTE &&
                     demote_aborted.exists(pg)) begin
          // a host write reached the page since the lock (HIC-MIG-05)
          r.status = `HIC_OS_ABORT;
          locked.delete(pg);
          ctx_locked.delete(r.ctx);
        end else if (r.code == `HIC_OP_COMMIT) begin
          tt[pg] = mo_entry[l*EntryW+:EntryW];
          locked.delete(pg);
          ctx_locked.delete(r.ctx);
        end else begin
          locked.delete(pg);
          ctx_locked.delete(r.ctx);
        end
        resq[l].push_back(r);
      end
      // a host write that aborts a demote is reported with the host code
      if (rst_n && notice_ctx >= 0 && l == PageDemote % Lanes) begin
        res_t r;
        r.due = cycle;
        r.ctx = notice_ctx;
        r.code = `HIC_OP_HOST;
        r.status = `HIC_OS_ABORT;
        r.entry = '0;
        resq[l].push_back(r);
        demote_aborted[PageDemote] = 1;
        notice_ctx = -1;
      end
      if (resq[l].size() != 0 && resq[l][0].due <= cycle) begin
        mres_valid[l] <= 1;
        mres_ctx[l*5+:5] <= resq[l][0].ctx;
        mres_code[l*3+:3] <= resq[l][0].code;
        mres_status[l*3+:3] <= resq[l][0].status;
        mres_entry[l*EntryW+:EntryW] <= resq[l][0].entry;
        void'(resq[l].pop_front());
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Line claims, grace periods and allocator
  // ----------------------------------------------------------------------------
  int frames_next = 'h960;
  int chunks_next = 'h200;
  int chunk_limit = 'h10000;
  int freed_chunks[$];
  int freed_frames[$];
  int given_chunks[$];
  int given_frames[$];
  logic [1:0] alloc_q[$];

  always @(posedge clk) begin
    lcr_valid <= 0;
    ar_valid  <= 0;
    if (rst_n) begin
      if (lc_valid && lc_ready) begin
        lcr_valid <= 1;
        lcr_ctx <= lc_ctx;
        lcr_line <= lc_line;
        lcr_go <= 1;
      end
      if ((cycle % 16 == 0) && !grace_hold) gp_count <= gp_count + 1;
      if (cycle % 16 == 8) gp_frame_count <= gp_frame_count + 1;
      if (alloc_q.size() != 0) begin
        ar_valid <= 1;
        ar_pool <= alloc_q[0];
        ar_ok <= !(alloc_q[0] == `HIC_POOL_CHUNK && chunks_next >= chunk_limit);
        if (alloc_q[0] == `HIC_POOL_CHUNK) begin
          ar_index <= chunks_next;
          if (chunks_next < chunk_limit) given_chunks.push_back(chunks_next);
          chunks_next++;
        end else begin
          ar_index <= frames_next;
          given_frames.push_back(frames_next);
          frames_next++;
        end
        void'(alloc_q.pop_front());
      end
      if (aq_valid && aq_ready) alloc_q.push_back(aq_pool);
      if (af_valid && af_ready) begin
        if (af_pool == `HIC_POOL_CHUNK) freed_chunks.push_back(af_index);
        else freed_frames.push_back(af_index);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Decompressor model: checks the block lines, produces the page
  // ----------------------------------------------------------------------------
  typedef struct {
    int job;
    int lines;
    int got;
    int pseed;
  } djob_t;
  djob_t djobs[$];
  typedef struct {
    logic [5:0] job;
    logic [5:0] line;
    logic [DataW-1:0] data;
    bit last;
    bit bad;
  } xout_t;
  xout_t xoq[$];
  int xs_pending_job = -1;
  int xs_pending_ok = 1;
  int xj_count = 0;
  bit bad_input_ok = 0;
  int malformed_seed = -1;
  int malformed_left = 0;
  // lines a malformed block yields before its failing sequence
  int malformed_lines = 0;
  // an output line of this number waits at the head while set
  int xo_stop_line = -1;
  int xo_lines = 0;
  int same_cycle_joins = 0;

  always @(posedge clk) begin
    xs_valid <= 0;
    if (rst_n) begin
      if (xs_pending_job >= 0) begin
        xs_valid <= 1;
        xs_job <= xs_pending_job;
        xs_ok <= xs_pending_ok;
        xs_reason <= xs_pending_ok ? 3'd0 : 3'd5;
        xs_pending_job = -1;
      end
      if (xj_valid && xj_ready) begin
        djob_t j;
        xj_count++;
        j.job   = xj_job;
        j.lines = (xj_length + 63) / 64;
        j.got   = 0;
        j.pseed = 0;
        djobs.push_back(j);
      end
      if (xi_valid && xi_ready) begin
        automatic int found = 0;
        for (int i = 0; i < djobs.size(); i++) begin
          if (djobs[i].job == xi_job && !found) begin
            found = 1;
            if (djobs[i].got == 0) djobs[i].pseed = xi_data[31:0];
            if (xi_data !== block_line(djobs[i].pseed, djobs[i].got) && !bad_input_ok) begin
              $display("FAIL mig %s seed=%0d job %0d block line %0d wrong", test_name, seed,
                       xi_job, djobs[i].got);
              errors++;
            end
            djobs[i].got++;
            if (djobs[i].got == djobs[i].lines && djobs[i].pseed == malformed_seed &&
                malformed_left > 0) begin
              malformed_left--;
              for (int k = 0; k < malformed_lines; k++) begin
                xout_t o;
                o.job  = djobs[i].job;
                o.line = k;
                o.data = page_line(djobs[i].pseed, k);
                o.last = (k == malformed_lines - 1);
                o.bad  = 1;
                xoq.push_back(o);
              end
              if (malformed_lines == 0) begin
                xs_pending_job = djobs[i].job;
                xs_pending_ok  = 0;
              end
              djobs.delete(i);
              i--;
            end else if (djobs[i].got == djobs[i].lines) begin
              for (int k = 0; k < 64; k++) begin
                xout_t o;
                o.job  = djobs[i].job;
                o.line = k;
                o.data = page_line(djobs[i].pseed, k);
                o.last = (k == 63);
                o.bad  = 0;
                xoq.push_back(o);
              end
              djobs.delete(i);
              i--;
            end
          end
        end
        if (!found) begin
          $display("FAIL mig %s seed=%0d input line of unknown job %0d", test_name, seed, xi_job);
          errors++;
        end
      end
      if (xo_valid && xo_ready && dj_valid && dj_ready && xo_job[5] && xo_line == dj_line) begin
        same_cycle_joins++;
      end
      if (xo_valid && xo_ready) begin
        xo_lines++;
        if (xoq[0].last) begin
          xs_pending_job = xoq[0].job;
          xs_pending_ok  = !xoq[0].bad;
        end
        void'(xoq.pop_front());
      end
    end
    xj_ready <= (djobs.size() < 4);
    xi_ready <= ($urandom_range(3) != 0);
  end

  always @(*) begin
    xo_valid = rst_n && (xoq.size() != 0) && (xs_pending_job < 0) &&
        !((xoq.size() != 0) && (xoq[0].line == xo_stop_line));
    xo_job   = (xoq.size() != 0) ? xoq[0].job : '0;
    xo_line  = (xoq.size() != 0) ? xoq[0].line : '0;
    xo_data  = (xoq.size() != 0) ? xoq[0].data : '0;
  end

  // ----------------------------------------------------------------------------
  // Compressor model: checks the frame lines, emits a 1,000-byte block
  // ----------------------------------------------------------------------------
  int cjob = -1;
  int cgot = 0;
  int cseed = 0;
  int cout = -1;
  int comp_lines = 16;
  logic [1:0] comp_status = `HIC_CS_BLOCK;
  int cancels = 0;
  int comp_jobs = 0;
  bit comp_hold = 0;

  always @(posedge clk) begin
    cs_valid <= 0;
    if (rst_n) begin
      if (cj_valid && cj_ready) begin
        cjob = cj_ctx;
        cgot = 0;
        comp_jobs++;
      end
      if (ci_valid && ci_ready) begin
        if (ci_data !== ((comp_status == `HIC_CS_ZERO) ? '0 : page_line(cseed, cgot))) begin
          $display("FAIL mig %s seed=%0d compressor input line %0d wrong", test_name, seed, cgot);
          errors++;
        end
        cgot++;
        if (cgot == 64) begin
          if (comp_lines == 0) begin
            cs_valid <= 1;
            cs_ctx <= cjob;
            cs_status <= comp_status;
            cs_length <= 0;
            cjob = -1;
          end else begin
            cout = 0;
          end
        end
      end
      if (cx_valid && cx_ctx == cjob) begin
        cancels++;
        cout = -1;
        cjob = -1;
      end else if (co_valid && co_ready) begin
        cout++;
        if (cout == comp_lines) begin
          cs_valid <= 1;
          cs_ctx <= cjob;
          cs_status <= comp_status;
          cs_length <= (comp_status == `HIC_CS_BLOCK) ? 1000 : 0;
          cout = -1;
          cjob = -1;
        end
      end
    end
    cj_ready <= (cjob < 0) && !comp_hold;
    ci_ready <= ($urandom_range(3) != 0);
  end

  always @(*) begin
    co_valid = rst_n && (cout >= 0);
    co_ctx   = cjob;
    co_index = (cout >= 0) ? cout : 0;
    co_data  = comp_line(cseed, (cout >= 0) ? cout : 0);
  end

  // ----------------------------------------------------------------------------
  // Forwarded lines and errors
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [7:0] tag;
    logic [DataW-1:0] data;
    logic [1:0] resp;
  } fwd_t;
  fwd_t fwd[$];
  logic [7:0] err_codes[$];
  logic [39:0] err_addrs[$];
  logic [23:0] err_infos[$];

  always @(posedge clk) begin
    if (rst_n && fr_valid && fr_ready) begin
      fwd_t f;
      f.tag  = fr_tag;
      f.data = fr_data;
      f.resp = fr_resp;
      fwd.push_back(f);
    end
    if (rst_n && err_valid) begin
      err_codes.push_back(err_rec[`HIC_ERR_CODE]);
      err_addrs.push_back(err_rec[`HIC_ERR_ADDR]);
      err_infos.push_back(err_rec[`HIC_ERR_INFO]);
    end
    if (rst_n) cycle++;
  end

  task automatic check_forward(logic [7:0] tag, logic [DataW-1:0] data, bit slverr = 0);
    int hit = 0;
    foreach (fwd[i]) begin
      if (fwd[i].tag == tag) begin
        hit++;
        if (slverr ? (fwd[i].resp != `HIC_RESP_SLVERR) :
            (fwd[i].data !== data || fwd[i].resp != `HIC_RESP_OKAY)) begin
          $display("FAIL mig %s seed=%0d forwarded line of tag %0h wrong", test_name, seed, tag);
          errors++;
        end
      end
    end
    if (hit != 1) begin
      $display("FAIL mig %s seed=%0d tag %0h forwarded %0d times", test_name, seed, tag, hit);
      errors++;
    end
  endtask

  task automatic check_frame(int frame, int pseed, bit zero);
    for (int k = 0; k < 64; k++) begin
      logic [DataW-1:0] want = zero ? '0 : page_line(pseed, k);
      logic [33:0] a = frame_line(frame, k);
      if (!mem.exists(a) || mem[a] !== want) begin
        $display("FAIL mig %s seed=%0d frame %0h line %0d wrong", test_name, seed, frame, k);
        errors++;
        break;
      end
    end
  endtask

  task automatic check_entry(int page, logic [EntryW-1:0] want);
    if (tt[page][EntryW-1:32] !== want[EntryW-1:32] || tt[page][15:0] !== want[15:0]) begin
      $display("FAIL mig %s seed=%0d entry of page %0h is %0h, expected %0h", test_name, seed,
               page, tt[page][127:0], want[127:0]);
      errors++;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Test
  // ----------------------------------------------------------------------------
  localparam int PagePromote = 'h10;
  localparam int PageRead = 'h20;
  localparam int PageZero = 'h30;
  localparam int PageDemote = 'h40;
  localparam int PageHigh = 'h50;
  localparam int PageLeft = 'h61;
  localparam int PageOther = 'h21;
  localparam int SeedPromote = 'h1234;
  localparam int SeedRead = 'h777;
  localparam int SeedDemote = 'h4321;
  localparam int SeedHigh = 'h5150;
  localparam int SeedLeft = 'h6161;
  localparam int SeedOther = 'h2121;

  task automatic check_errors(logic [7:0] code, int page, int count);
    int hit = 0;
    foreach (err_codes[i]) begin
      if (err_codes[i] == code && err_addrs[i] == {page[27:0], 12'd0}) hit++;
      // info fields of the Interface Specification: the reason the
      // testbench gave for a malformed block, a response code otherwise
      if ((err_codes[i] == `HIC_EC_MALFORMED && err_infos[i] != 24'd5) ||
          (err_codes[i] != `HIC_EC_MALFORMED && err_infos[i][23:2] != 22'd0)) begin
        $display("FAIL mig %s seed=%0d error record %0d of code %0h has info %0h", test_name,
                 seed, i, err_codes[i], err_infos[i]);
        errors++;
      end
    end
    if (hit != count || err_codes.size() != count) begin
      $display("FAIL mig %s seed=%0d %0d error records of code %0h for page %0h, %0d in all",
               test_name, seed, hit, code, page, err_codes.size());
      errors++;
    end
  endtask

  task automatic push_command(logic [`HIC_CMD_REC_W-1:0] rec);
    cmd_rec = rec;
    cmd_valid <= 1;
    do @(posedge clk); while (!cmd_ready);
    cmd_valid <= 0;
  endtask

  // one completion with status OK and the given count
  task automatic expect_completion(int count);
    int waited = 0;
    while (!cpl_valid && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    if (!cpl_valid || cpl_rec[19:16] != `HIC_CPL_OK || cpl_rec[63:32] != 32'(count)) begin
      $display("FAIL mig %s seed=%0d completion valid %0d status %0d count %0d, expected %0d",
               test_name, seed, cpl_valid, cpl_rec[19:16], cpl_rec[63:32], count);
      errors++;
    end
  endtask

  task automatic wait_idle(int chunks, int frames);
    int waited = 0;
    repeat (20) @(posedge clk);
    while (!(mig_idle && freed_chunks.size() >= chunks && freed_frames.size() >= frames) &&
           waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= Timeout) begin
      $display("FAIL mig %s seed=%0d timeout, idle=%0d", test_name, seed, mig_idle);
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic start_promote(int page, int ctx, int frame, bit trig, logic [7:0] tag, int line);
    locked[page] = 1;
    ctx_locked[ctx] = 1;
    ps_valid <= 1;
    ps_ctx   <= ctx;
    ps_kind  <= `HIC_MK_PROMOTE;
    ps_page  <= page;
    ps_entry <= tt[page];
    ps_frame <= frame;
    ps_trig  <= trig;
    ps_tag   <= tag;
    ps_line  <= line;
    @(posedge clk);
    ps_valid <= 0;
  endtask

  task automatic read_only(int page, logic [7:0] tag, int line);
    dj_valid <= 1;
    dj_page  <= page;
    dj_entry <= tt[page];
    dj_tag   <= tag;
    dj_line  <= line;
    do @(posedge clk); while (!dj_ready);
    dj_valid <= 0;
  endtask

  // the 64 lines of one read, one a cycle, each on its own tag
  task automatic read_burst(int page, logic [7:0] first_tag);
    dj_valid <= 1;
    dj_page  <= page;
    dj_entry <= tt[page];
    for (int li = 0; li < 64; li++) begin
      dj_tag  <= first_tag + 8'(li);
      dj_line <= li;
      do @(posedge clk); while (!dj_ready);
    end
    dj_valid <= 0;
  endtask

  task automatic demote(int page);
    hc_demote_valid <= 1;
    hc_demote_page  <= page;
    do @(posedge clk); while (!hc_demote_ready);
    hc_demote_valid <= 0;
  endtask

  task automatic check_frees(int chunks, int frames, int frame);
    if (freed_chunks.size() != chunks || freed_frames.size() != frames ||
        (frames == 1 && freed_frames[0] != frame)) begin
      $display("FAIL mig %s seed=%0d freed %0d chunks and %0d frames, expected %0d and %0d",
               test_name, seed, freed_chunks.size(), freed_frames.size(), chunks, frames);
      errors++;
    end
    foreach (freed_chunks[i]) begin
      foreach (freed_chunks[j]) begin
        if (i < j && freed_chunks[i] == freed_chunks[j]) begin
          $display("FAIL mig %s seed=%0d chunk %0h freed twice", test_name, seed, freed_chunks[i]);
          errors++;
        end
      end
    end
  endtask

  // every index the allocator handed out comes back exactly once, and nothing else
  task automatic check_returned(int pool_name, int given[$], int freed[$]);
    foreach (given[i]) begin
      int hits[$];
      hits = freed.find_index() with (item == given[i]);
      if (hits.size() != 1) begin
        $display("FAIL mig %s seed=%0d %s %0h allocated and freed %0d times", test_name, seed,
                 pool_name == 0 ? "chunk" : "frame", given[i], hits.size());
        errors++;
      end
    end
    foreach (freed[i]) begin
      int hits[$];
      hits = given.find_index() with (item == freed[i]);
      if (hits.size() == 0) begin
        $display("FAIL mig %s seed=%0d %s %0h freed but never allocated", test_name, seed,
                 pool_name == 0 ? "chunk" : "frame", freed[i]);
        errors++;
      end
    end
  endtask

  // the lowest lock entry that holds no lock and whose context is idle
  function automatic int spare_ctx();
    for (int c = 0; c < `HIC_LK_ENTRIES; c++) begin
      if (!ctx_locked.exists(c) && !ctx_active[c]) return c;
    end
    return -1;
  endfunction

  task automatic place_block(int pseed, int length, int c0, int c1);
    for (int li = 0; li < (length + 63) / 64; li++) begin
      mem[chunk_line(li<8?c0 : c1, li%8)] = block_line(pseed, li);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Late joins of a running decompress-only job
  // ----------------------------------------------------------------------------
  task automatic check_dj_counts(string step, int starts, int reads);
    if (xj_count != starts || line_reads != reads) begin
      $display("FAIL mig %s seed=%0d %s: %0d decompressor starts and %0d chunk line reads, expected %0d and %0d",
               test_name, seed, step, xj_count, line_reads, starts, reads);
      errors++;
    end
  endtask

  // Requests of one block arrive after its job has started: line 0 before the
  // first output line, the next line while the output waits, the line on the
  // output in the same cycle, and a line that the first attempt of a
  // malformed block produced before the retry. Each joins the running job.
  task automatic run_dj_join();
    int seen;
    fr_always = 1;

    // good block
    xo_stop_line = 10;
    read_only(PageRead, 8'h90, 5);
    @(posedge clk iff (xj_valid && xj_ready));
    seen = xo_lines;
    read_only(PageRead, 8'h91, 0);
    if (xo_lines != seen) begin
      $display("FAIL mig %s seed=%0d an output line left before the line 0 request", test_name,
               seed);
      errors++;
    end
    @(posedge clk iff (xoq.size() != 0 && xoq[0].line == 10 && !xo_valid));
    repeat (4) @(posedge clk);
    read_only(PageRead, 8'h92, 10);
    xo_stop_line <= 11;
    @(posedge clk iff (xoq.size() != 0 && xoq[0].line == 11 && !xo_valid));
    repeat (4) @(posedge clk);
    dj_valid     <= 1;
    dj_page      <= PageRead;
    dj_entry     <= tt[PageRead];
    dj_tag       <= 8'h93;
    dj_line      <= 11;
    xo_stop_line <= -1;
    @(posedge clk);
    dj_valid <= 0;
    wait_idle(0, 0);
    if (same_cycle_joins != 1) begin
      $display("FAIL mig %s seed=%0d the line 11 request did not meet its output line", test_name,
               seed);
      errors++;
    end
    check_dj_counts("good block", 1, 11);
    check_forward(8'h90, page_line(SeedRead, 5));
    check_forward(8'h91, page_line(SeedRead, 0));
    check_forward(8'h92, page_line(SeedRead, 10));
    check_forward(8'h93, page_line(SeedRead, 11));
    check_errors(8'h00, 0, 0);

    // malformed twice: one job decodes twice and writes one record
    fwd.delete();
    xj_count = 0;
    line_reads = 0;
    malformed_seed = SeedRead;
    malformed_left = 1000;
    read_only(PageRead, 8'hA0, 27);
    @(posedge clk iff (xj_valid && xj_ready));
    read_only(PageRead, 8'hA1, 0);
    read_only(PageRead, 8'hA2, 5);
    wait_idle(0, 0);
    check_dj_counts("malformed block", 2, 22);
    check_forward(8'hA0, '0, 1);
    check_forward(8'hA1, '0, 1);
    check_forward(8'hA2, '0, 1);
    check_errors(`HIC_EC_MALFORMED, PageRead, 1);

    // the first attempt yields lines 0 to 3, then the retry decodes the block
    fwd.delete();
    err_codes.delete();
    err_addrs.delete();
    err_infos.delete();
    xj_count = 0;
    line_reads = 0;
    malformed_left = 1;
    malformed_lines = 4;
    read_only(PageRead, 8'hB0, 2);
    read_only(PageRead, 8'hB1, 30);
    @(posedge clk iff (xs_valid && !xs_ok));
    seen = xo_lines;
    read_only(PageRead, 8'hB2, 1);
    if (xo_lines != seen) begin
      $display("FAIL mig %s seed=%0d the retry sent a line before the line 1 request", test_name,
               seed);
      errors++;
    end
    wait_idle(0, 0);
    check_dj_counts("retried block", 2, 22);
    check_forward(8'hB0, page_line(SeedRead, 2));
    check_forward(8'hB1, page_line(SeedRead, 30));
    check_forward(8'hB2, page_line(SeedRead, 1));
    check_errors(8'h00, 0, 0);
  endtask

  task automatic run_smoke();
    // demand promote with its trigger line
    locked[PagePromote] = 1;
    ps_valid <= 1;
    ps_ctx   <= 3;
    ps_kind  <= `HIC_MK_PROMOTE;
    ps_page  <= PagePromote;
    ps_entry <= tt[PagePromote];
    ps_frame <= 'h950;
    ps_trig  <= 1;
    ps_tag   <= 8'h21;
    ps_line  <= 5;
    @(posedge clk);
    ps_valid <= 0;

    // two reads of one compressed page, merged into one job
    dj_valid <= 1;
    dj_page  <= PageRead;
    dj_entry <= tt[PageRead];
    dj_tag   <= 8'h81;
    dj_line  <= 7;
    do @(posedge clk); while (!dj_ready);
    dj_tag  <= 8'h82;
    dj_line <= 9;
    do @(posedge clk); while (!dj_ready);
    dj_valid <= 0;

    // zero promote
    locked[PageZero] = 1;
    ps_valid <= 1;
    ps_ctx   <= 4;
    ps_kind  <= `HIC_MK_PROMOTE_ZERO;
    ps_page  <= PageZero;
    ps_entry <= '0;
    ps_frame <= 'h951;
    ps_trig  <= 0;
    @(posedge clk);
    ps_valid <= 0;

    // background demote
    hc_demote_valid <= 1;
    hc_demote_page <= PageDemote;
    do @(posedge clk); while (!hc_demote_ready);
    hc_demote_valid <= 0;

    // wait for the engine to drain
    begin
      automatic int waited = 0;
      repeat (20) @(posedge clk);
      while (!(mig_idle && freed_chunks.size() >= 2 && freed_frames.size() >= 1) &&
             waited < Timeout) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= Timeout) begin
        $display("FAIL mig %s seed=%0d timeout, idle=%0d", test_name, seed, mig_idle);
        errors++;
      end
    end
    repeat (20) @(posedge clk);

    check_forward(8'h21, page_line(SeedPromote, 5));
    check_forward(8'h81, page_line(SeedRead, 7));
    check_forward(8'h82, page_line(SeedRead, 9));
    check_entry(PagePromote, near_entry('h950));
    check_frame('h950, SeedPromote, 0);
    check_entry(PageZero, near_entry('h951));
    check_frame('h951, 0, 1);
    check_entry(PageRead, comp_entry(700, 11, 12));
    begin
      automatic logic [EntryW-1:0] want = comp_entry(1000, 'h200, 'h201);
      check_entry(PageDemote, want);
      for (int k = 0; k < 16; k++) begin
        automatic logic [33:0] a = chunk_line(k < 8 ? 'h200 : 'h201, k % 8);
        if (!mem.exists(a) || mem[a] !== comp_line(SeedDemote, k)) begin
          $display("FAIL mig %s seed=%0d demoted block line %0d wrong", test_name, seed, k);
          errors++;
          break;
        end
      end
    end
    if (!(freed_chunks.size() == 2 && freed_chunks[0] == 5 && freed_chunks[1] == 9)) begin
      $display("FAIL mig %s seed=%0d promote source chunks not freed once each (%0d frees)",
               test_name, seed, freed_chunks.size());
      errors++;
    end
    if (!(freed_frames.size() == 1 && freed_frames[0] == 'h952)) begin
      $display("FAIL mig %s seed=%0d demote source frame not freed once", test_name, seed);
      errors++;
    end
    check_errors(8'h00, 0, 0);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    place_block(SeedPromote, 1000, 5, 9);
    place_block(SeedRead, 700, 11, 12);
    tt[PagePromote] = comp_entry(1000, 5, 9);
    tt[PageRead] = comp_entry(700, 11, 12);
    tt[PageZero] = '0;
    tt[PageDemote] = near_entry('h952);
    for (int k = 0; k < 64; k++) begin
      mem[frame_line('h951, k)] = {16{32'hDEADBEEF}};
      mem[frame_line('h952, k)] = page_line(SeedDemote, k);
    end
    cseed = SeedDemote;

    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    if (test_name == "smoke") begin
      run_smoke();
    end else if (test_name == "promote_err") begin
      // both reads of one chunk line fail before any write was redirected
      fail_addr = chunk_line(9, 0);
      fail_left = 2;
      bad_input_ok = 1;
      start_promote(PagePromote, 3, 'h950, 1, 8'h21, 5);
      wait_idle(0, 1);
      check_forward(8'h21, '0, 1);
      check_entry(PagePromote, comp_entry(1000, 5, 9));
      check_errors(`HIC_EC_MIG_RD, PagePromote, 1);
      if (reads_of_fail != 2) begin
        $display("FAIL mig %s seed=%0d failing line read %0d times", test_name, seed,
                 reads_of_fail);
        errors++;
      end
      if (!(freed_frames.size() == 1 && freed_frames[0] == 'h950 && freed_chunks.size() == 0)) begin
        $display("FAIL mig %s seed=%0d aborted promote frees wrong", test_name, seed);
        errors++;
      end
    end else if (test_name == "read_retry") begin
      // one failed read is retried and the promote completes
      fail_addr = chunk_line(5, 3);
      fail_left = 1;
      start_promote(PagePromote, 3, 'h950, 1, 8'h21, 5);
      wait_idle(2, 0);
      check_forward(8'h21, page_line(SeedPromote, 5));
      check_entry(PagePromote, near_entry('h950));
      check_frame('h950, SeedPromote, 0);
      check_errors(`HIC_EC_MIG_RD, PagePromote, 0);
    end else if (test_name == "malformed") begin
      // a decompress-only read whose block is malformed twice
      malformed_seed = SeedRead;
      malformed_left = 1000;
      read_only(PageRead, 8'h81, 7);
      read_only(PageRead, 8'h82, 9);
      wait_idle(0, 0);
      check_forward(8'h81, '0, 1);
      check_forward(8'h82, '0, 1);
      check_entry(PageRead, comp_entry(700, 11, 12));
      // every job decodes twice and writes one record
      if (xj_count == 0 || xj_count % 2 != 0) begin
        $display("FAIL mig %s seed=%0d %0d decompressor starts", test_name, seed, xj_count);
        errors++;
      end
      check_errors(`HIC_EC_MALFORMED, PageRead, xj_count / 2);
    end else if (test_name == "commit_miss") begin
      // the commit finds its entry evicted and is issued again after the fill
      miss_left = 1;
      start_promote(PagePromote, 3, 'h950, 1, 8'h21, 5);
      wait_idle(2, 0);
      check_forward(8'h21, page_line(SeedPromote, 5));
      check_entry(PagePromote, near_entry('h950));
      check_frame('h950, SeedPromote, 0);
      if (commit_misses != 1) begin
        $display("FAIL mig %s seed=%0d %0d commit misses", test_name, seed, commit_misses);
        errors++;
      end
      check_errors(8'h00, 0, 0);
    end else if (test_name == "commit_wait") begin
      // The commit of a promote whose frame holds a host write finds its set
      // all pinned. The lock is kept and the commit is issued again only
      // after a way of its own bank is made clean, at once when that happens
      // between the commit and its result (seed 2).
      wait_left = 1;
      wait_window = (seed == 2);
      start_promote(PagePromote, 3, 'h950, 1, 8'h21, 5);
      @(posedge clk iff (wait_left == 0));
      repeat (400) @(posedge clk);
      if (seed != 2) begin
        if (commits_seen != 1 || releases_seen != 0 || !locked.exists(PagePromote)) begin
          $display("FAIL mig %s seed=%0d before a way is free: %0d commits, %0d releases",
                   test_name, seed, commits_seen, releases_seen);
          errors++;
        end
        wf_bank = (PagePromote + 1) % Lanes;
        wf_due  = cycle;
        repeat (200) @(posedge clk);
        if (commits_seen != 1) begin
          $display("FAIL mig %s seed=%0d a way freed in another bank issued the commit",
                   test_name, seed);
          errors++;
        end
        wf_bank = PagePromote % Lanes;
        wf_due  = cycle;
      end
      wait_idle(2, 0);
      check_forward(8'h21, page_line(SeedPromote, 5));
      check_entry(PagePromote, near_entry('h950));
      check_frame('h950, SeedPromote, 0);
      if (commits_seen != 2 || releases_seen != 0) begin
        $display("FAIL mig %s seed=%0d %0d commits and %0d releases, expected 2 and 0",
                 test_name, seed, commits_seen, releases_seen);
        errors++;
      end
      check_errors(8'h00, 0, 0);
    end else if (test_name == "frame_bound") begin
      // a destination frame below the frame bound is released at commit
      start_promote(PagePromote, 3, 'h50, 1, 8'h21, 5);
      wait_idle(0, 1);
      check_forward(8'h21, page_line(SeedPromote, 5));
      check_entry(PagePromote, comp_entry(1000, 5, 9));
      check_frees(0, 1, 'h50);
      check_errors(8'h00, 0, 0);
    end else if (test_name == "demote_pinned") begin
      // the demote holds its chunks when its commit finds the entry pinned, so
      // it falls back to a release and the chunks go back to the pool
      pin_left = 1;
      demote(PageDemote);
      wait_idle(2, 0);
      check_entry(PageDemote, near_entry('h952));
      if (given_chunks.size() != 2 || given_frames.size() != 0) begin
        $display("FAIL mig %s seed=%0d %0d chunks and %0d frames allocated, expected 2 and 0",
                 test_name, seed, given_chunks.size(), given_frames.size());
        errors++;
      end
      if (pin_left != 0) begin
        $display("FAIL mig %s seed=%0d the commit was never issued", test_name, seed);
        errors++;
      end
      check_returned(0, given_chunks, freed_chunks);
      check_returned(1, given_frames, freed_frames);
      if (locked.exists(PageDemote)) begin
        $display("FAIL mig %s seed=%0d page still locked after the release", test_name, seed);
        errors++;
      end
    end else if (test_name == "demote_abort") begin
      // A host write aborts a demote that waits for its grace period (seed 2),
      // which is released at once with no compressor job and nothing to free.
      // A job already offered to a busy compressor (seed 1) is withdrawn, so
      // that demote is released in the same way and no job ever runs.
      comp_hold = 1;
      demote(PageDemote);
      @(posedge clk iff (demote_ctx >= 0 && locked.exists(PageDemote)));
      repeat (seed == 1 ? 300 : 4) @(posedge clk);
      if (seed == 1 && !cj_valid) begin
        $display("FAIL mig %s seed=%0d no compressor job offered before the write", test_name,
                 seed);
        errors++;
      end
      notice_ctx = demote_ctx;
      if (seed == 1) begin
        repeat (100) @(posedge clk);
        comp_hold = 0;
      end
      wait_idle(0, 0);
      comp_hold = 0;
      check_entry(PageDemote, near_entry('h952));
      check_frees(0, 0, 0);
      check_returned(0, given_chunks, freed_chunks);
      if (locked.exists(PageDemote)) begin
        $display("FAIL mig %s seed=%0d page still locked after the abort", test_name, seed);
        errors++;
      end
      if (comp_jobs != 0) begin
        $display("FAIL mig %s seed=%0d %0d compressor jobs", test_name, seed, comp_jobs);
        errors++;
      end
      check_errors(8'h00, 0, 0);
    end else if (test_name == "demote_zero") begin
      // an all-zero page becomes a zero page and frees its frame
      for (int k = 0; k < 64; k++) mem[frame_line('h952, k)] = '0;
      comp_lines  = 0;
      comp_status = `HIC_CS_ZERO;
      demote(PageDemote);
      wait_idle(0, 1);
      check_entry(PageDemote, '0);
      check_frees(0, 1, 'h952);
      check_errors(8'h00, 0, 0);
    end else if (test_name == "demote_incomp") begin
      // seven chunks written, then the block overflows: chunks freed at once
      comp_lines  = 56;
      comp_status = `HIC_CS_INCOMP;
      demote(PageDemote);
      wait_idle(7, 0);
      begin
        automatic logic [EntryW-1:0] want = near_entry('h952);
        want[3] = 1'b1;
        check_entry(PageDemote, want);
        if (tt[PageDemote][3] !== 1'b1) begin
          $display("FAIL mig %s seed=%0d incompressible flag not set", test_name, seed);
          errors++;
        end
      end
      check_frees(7, 0, 0);
      check_errors(8'h00, 0, 0);
    end else if (test_name == "demote_nospace") begin
      // the second chunk cannot be allocated: the compressor runs to its end
      // and reports a block, so the demote aborts, the page stays near without
      // the flag and the first chunk returns at once
      chunk_limit = 'h201;
      comp_lines  = 40;
      demote(PageDemote);
      wait_idle(1, 0);
      check_entry(PageDemote, near_entry('h952));
      check_frees(1, 0, 0);
      if (cancels != 0) begin
        $display("FAIL mig %s seed=%0d %0d compressor cancels", test_name, seed, cancels);
        errors++;
      end
      check_errors(8'h00, 0, 0);
    end else if (test_name == "walker_locked") begin
      // a RANGE_DISABLE move finds its page locked by a demand promote that
      // then aborts, waits for the release and promotes the page itself
      fail_addr = chunk_line(9, 0);
      fail_left = 2;
      bad_input_ok = 1;
      push_command({24'd0, 32'd1, 32'(PagePromote), 8'h5a, `HIC_CMD_RANGE_DISABLE});
      @(posedge clk iff wm_valid);
      start_promote(PagePromote, 3, 'h950, 0, 8'h21, 5);
      expect_completion(1);
      wait_idle(2, 1);
      if (tt[PagePromote][2:0] != `HIC_ST_NEAR) begin
        $display("FAIL mig %s seed=%0d page not promoted by the walker", test_name, seed);
        errors++;
      end
      if (locked_results == 0) begin
        $display("FAIL mig %s seed=%0d the walker move never found the page locked", test_name,
                 seed);
        errors++;
      end
      check_errors(`HIC_EC_MIG_RD, PagePromote, 1);
    end else if (test_name == "acquire_reuse") begin
      // A RANGE_DISABLE move presents its ACQUIRE to a bank that takes nothing
      // for a while. Meanwhile a demand promote in another bank is given the
      // lock table's spare entry and commits. The ACQUIRE must not lock the
      // walker's page for a context that no longer runs its move.
      automatic int bank = PagePromote % Lanes;
      automatic int ctx;
      automatic int waited = 0;
      place_block(SeedOther, 900, 20, 21);
      tt[PageOther] = comp_entry(900, 20, 21);
      mo_hold[bank] = 1'b1;
      push_command({24'd0, 32'd1, 32'(PagePromote), 8'h5c, `HIC_CMD_RANGE_DISABLE});
      @(posedge clk iff (mo_valid[bank] && mo_code[bank*3+:3] == `HIC_OP_ACQUIRE));
      repeat (20) @(posedge clk);
      ctx = spare_ctx();
      if (ctx < 0) begin
        $display("FAIL mig %s seed=%0d no spare lock entry", test_name, seed);
        errors++;
      end else begin
        start_promote(PageOther, ctx, 'h950, 1, 8'h23, 4);
      end
      while (locked.exists(PageOther) && waited < Timeout) begin
        @(posedge clk);
        waited++;
      end
      if (locked.exists(PageOther)) begin
        $display("FAIL mig %s seed=%0d the demand promote never committed", test_name, seed);
        errors++;
      end
      repeat (50) @(posedge clk);
      mo_hold[bank] = 1'b0;
      expect_completion(1);
      wait_idle(4, 0);
      if (locked.size() != 0) begin
        foreach (locked[pg]) begin
          $display("FAIL mig %s seed=%0d page %0h still locked", test_name, seed, pg);
        end
        errors++;
      end
      if (tt[PagePromote][2:0] != `HIC_ST_NEAR) begin
        $display("FAIL mig %s seed=%0d page %0h not promoted by the walker", test_name, seed,
                 PagePromote);
        errors++;
      end
      check_entry(PageOther, near_entry('h950));
      check_frame('h950, SeedOther, 0);
      check_forward(8'h23, page_line(SeedOther, 4));
      check_errors(8'h00, 0, 0);
    end else if (test_name == "record_wait") begin
      // A compressed promote commits while the grace period of every demand
      // access is held, so its chunk record cannot be returned. A zero promote
      // then takes the lock table's spare entry and must commit within its
      // own pass, whichever context it is given.
      automatic int first = spare_ctx();
      automatic int second;
      automatic int waited = 0;
      grace_hold = 1;
      start_promote(PagePromote, first, 'h950, 1, 8'h21, 5);
      while (locked.exists(PagePromote) && waited < Timeout) begin
        @(posedge clk);
        waited++;
      end
      repeat (4) @(posedge clk);
      check_entry(PagePromote, near_entry('h950));
      second = spare_ctx();
      if (second < 0) begin
        $display("FAIL mig %s seed=%0d no spare lock entry", test_name, seed);
        errors++;
      end else begin
        locked[PageZero] = 1;
        ctx_locked[second] = 1;
        ps_valid <= 1;
        ps_ctx   <= second;
        ps_kind  <= `HIC_MK_PROMOTE_ZERO;
        ps_page  <= PageZero;
        ps_entry <= '0;
        ps_frame <= 'h951;
        ps_trig  <= 0;
        @(posedge clk);
        ps_valid <= 0;
      end
      waited = 0;
      while (locked.exists(PageZero) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (locked.exists(PageZero)) begin
        $display("FAIL mig %s seed=%0d zero promote on context %0d not committed in %0d cycles with the chunk grace period held (first context %0d)",
                 test_name, seed, second, waited, first);
        errors++;
      end
      if (freed_chunks.size() != 0) begin
        $display("FAIL mig %s seed=%0d %0d chunks freed inside a held grace period", test_name,
                 seed, freed_chunks.size());
        errors++;
      end
      grace_hold = 0;
      wait_idle(2, 0);
      check_forward(8'h21, page_line(SeedPromote, 5));
      check_entry(PageZero, near_entry('h951));
      check_frame('h951, 0, 1);
      if (!(freed_chunks.size() == 2 && freed_chunks[0] == 5 && freed_chunks[1] == 9 &&
            freed_frames.size() == 0)) begin
        $display("FAIL mig %s seed=%0d frees after the grace period: %0d chunks, %0d frames",
                 test_name, seed, freed_chunks.size(), freed_frames.size());
        errors++;
      end
      check_errors(8'h00, 0, 0);
    end else if (test_name == "evacuate_left") begin
      // A shrink to 0x3000 chunks. The walk reads PageLeft with chunks above
      // the new limit, but the page holds chunks below it by the time its
      // evacuate takes the lock, so only PageHigh is moved.
      place_block(SeedHigh, 600, 'h3200, 'h3201);
      place_block(SeedLeft, 900, 'h3100, 'h3101);
      place_block(SeedLeft, 900, 'h60, 'h61);
      tt[PageHigh] = comp_entry(600, 'h3200, 'h3201);
      tt[PageLeft] = comp_entry(900, 'h3100, 'h3101);
      swap_page = PageLeft;
      swap_entry = comp_entry(900, 'h60, 'h61);
      push_command({24'd0, 32'd0, 32'h3000, 8'h5b, `HIC_CMD_RESIZE});
      expect_completion(1);
      wait_idle(2, 0);
      if (swap_page >= 0) begin
        $display("FAIL mig %s seed=%0d the walk never read page %0h", test_name, seed, PageLeft);
        errors++;
      end
      check_entry(PageLeft, comp_entry(900, 'h60, 'h61));
      if (given_chunks.size() != 2) begin
        $display("FAIL mig %s seed=%0d %0d chunks allocated, expected 2", test_name, seed,
                 given_chunks.size());
        errors++;
      end else begin
        check_entry(PageHigh, comp_entry(600, given_chunks[0], given_chunks[1]));
        for (int li = 0; li < 10; li++) begin
          if (mem[chunk_line(given_chunks[li/8], li%8)] !== block_line(SeedHigh, li)) begin
            $display("FAIL mig %s seed=%0d moved block line %0d wrong", test_name, seed, li);
            errors++;
          end
        end
      end
      check_frees(2, 0, 0);
      check_errors(8'h00, 0, 0);
    end else if (test_name == "dj_merge") begin
      // a read of a line the running job has not produced yet joins it, and a
      // read of a line it has passed opens a second job
      read_only(PageRead, 8'h81, 60);
      @(posedge clk iff (xo_valid && xo_ready && xo_job[5] && xo_line == 10));
      read_only(PageRead, 8'h82, 62);
      wait_idle(0, 0);
      if (xj_count != 1) begin
        $display("FAIL mig %s seed=%0d %0d decompress jobs, expected 1", test_name, seed, xj_count);
        errors++;
      end
      read_only(PageRead, 8'h83, 60);
      @(posedge clk iff (xo_valid && xo_ready && xo_job[5] && xo_line == 10));
      read_only(PageRead, 8'h84, 2);
      wait_idle(0, 0);
      if (xj_count != 3) begin
        $display("FAIL mig %s seed=%0d %0d decompress jobs, expected 3", test_name, seed, xj_count);
        errors++;
      end
      check_forward(8'h81, page_line(SeedRead, 60));
      check_forward(8'h82, page_line(SeedRead, 62));
      check_forward(8'h83, page_line(SeedRead, 60));
      check_forward(8'h84, page_line(SeedRead, 2));
      check_errors(8'h00, 0, 0);
    end else if (test_name == "dj_join") begin
      run_dj_join();
    end else if (test_name == "dj_burst") begin
      // every line of a 64-line read joins one job, on a good block and on a
      // malformed one, which decodes twice and writes one record
      read_burst(PageRead, 8'h00);
      wait_idle(0, 0);
      if (xj_count != 1) begin
        $display("FAIL mig %s seed=%0d %0d decompressor starts for one read, expected 1",
                 test_name, seed, xj_count);
        errors++;
      end
      for (int li = 0; li < 64; li++) check_forward(8'(li), page_line(SeedRead, li));
      check_errors(8'h00, 0, 0);
      fwd.delete();
      malformed_seed = SeedRead;
      malformed_left = 1000;
      read_burst(PageRead, 8'h80);
      wait_idle(0, 0);
      if (xj_count != 3) begin
        $display("FAIL mig %s seed=%0d %0d decompressor starts for a malformed read, expected 2",
                 test_name, seed, xj_count - 1);
        errors++;
      end
      for (int li = 0; li < 64; li++) check_forward(8'h80 + 8'(li), '0, 1);
      check_entry(PageRead, comp_entry(700, 11, 12));
      check_errors(`HIC_EC_MALFORMED, PageRead, 1);
    end else if (test_name == "demote_disabled") begin
      // A candidate taken in the cycle CTRL.ENABLE clears waits in the
      // candidate buffer, which is emptied, so it takes no lock even after
      // the block is enabled again. A later candidate of the same page
      // demotes it.
      hc_demote_valid <= 1;
      hc_demote_page  <= PageDemote;
      do @(posedge clk); while (!hc_demote_ready);
      hc_demote_valid <= 0;
      cfg_enable      <= 0;
      repeat (40) @(posedge clk);
      cfg_enable <= 1;
      repeat (40) @(posedge clk);
      if (demote_acquires != 0 || !mig_idle) begin
        $display("FAIL mig %s seed=%0d %0d demote ACQUIREs, idle=%0d after the disable",
                 test_name, seed, demote_acquires, mig_idle);
        errors++;
      end
      for (int k = 0; k < 64; k++) mem[frame_line('h952, k)] = '0;
      comp_lines  = 0;
      comp_status = `HIC_CS_ZERO;
      demote(PageDemote);
      wait_idle(0, 1);
      if (demote_acquires != 1) begin
        $display("FAIL mig %s seed=%0d %0d demote ACQUIREs after the enable", test_name, seed,
                 demote_acquires);
        errors++;
      end
      check_entry(PageDemote, '0);
      check_frees(0, 1, 'h952);
      check_errors(8'h00, 0, 0);
    end else if (test_name == "demote_incomp_nospace") begin
      // the third chunk cannot be allocated and the block then overflows: the
      // page stays near with its incompressible flag set
      chunk_limit = 'h202;
      comp_lines  = 56;
      comp_status = `HIC_CS_INCOMP;
      demote(PageDemote);
      wait_idle(2, 0);
      begin
        automatic logic [EntryW-1:0] want = near_entry('h952);
        want[3] = 1'b1;
        check_entry(PageDemote, want);
      end
      check_frees(2, 0, 0);
      if (cancels != 0) begin
        $display("FAIL mig %s seed=%0d %0d compressor cancels", test_name, seed, cancels);
        errors++;
      end
      check_errors(8'h00, 0, 0);
    end else begin
      $display("FAIL mig %s seed=%0d unknown test", test_name, seed);
      errors++;
    end
    if (errors == 0) $display("PASS mig %s seed=%0d", test_name, seed);
    $finish;
  end

  initial begin
    #(1000 * 200000);
    $display("FAIL mig %s seed=%0d watchdog", test_name, seed);
    $finish;
  end

endmodule
