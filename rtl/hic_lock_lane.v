// ============================================================================
// hic_lock_lane.v : dispatch decision of one bank lane
// ============================================================================

`include "hic_defs.vh"

module hic_lock_lane #(
    parameter integer FAR_EN  = 1,
    parameter integer ENTRIES = `HIC_LK_ENTRIES,
    parameter integer CTX_W   = $clog2(ENTRIES)
) (
    input wire clk,
    input wire rst_n,

    // dispatch stage of the bank
    input  wire                      dp_valid,
    input  wire [    `HIC_TAG_W-1:0] dp_tag,
    input  wire [   `HIC_LINE_W-1:0] dp_line,
    input  wire [     `HIC_LK_W-1:0] dp_kind,
    input  wire [`HIC_PAYLOAD_W-1:0] dp_entry,
    input  wire [     `HIC_OP_W-1:0] dp_op,
    input  wire [         CTX_W-1:0] dp_ctx,
    input  wire [     `HIC_MK_W-1:0] dp_mkind,
    input  wire [`HIC_PAYLOAD_W-1:0] dp_new,
    input  wire                      dp_miss,
    input  wire                      dp_full,
    output wire                      dp_ready,

    // lock found by the compare and the entries it names
    input wire [    ENTRIES-1:0] hit,
    input wire [  `HIC_MK_W-1:0] view_kind,
    input wire                   view_final,
    input wire                   view_direct,
    input wire [            1:0] view_state,
    input wire                   op_busy,
    input wire [  `HIC_MK_W-1:0] op_kind,
    input wire                   op_abort,
    input wire                   op_dirty,
    input wire                   op_writes,
    input wire                   op_wrote,
    input wire                   flag_failed,
    input wire                   flag_expired,
    input wire                   disabled,

    // promote start
    input  wire                  can_start,
    input  wire                  start_lane,
    input  wire [     CTX_W-1:0] spare_ctx,
    input  wire [`HIC_IDX_W-1:0] fd_frame,
    output wire                  start_request,

    // table actions
    output wire                           act_install,
    output wire                           act_release,
    output wire                           act_redirect,
    output wire                           act_dirty,
    output wire                           act_abort,
    output wire                           act_count,
    output wire                           act_cancel,
    output wire                           act_fail,
    output wire                           act_wrote,
    output wire                           act_direct,
    output wire [              CTX_W-1:0] act_ctx,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] act_line,
    output wire [        `HIC_PAGE_W-1:0] act_page,
    output wire [          `HIC_MK_W-1:0] act_kind,
    output wire [        `HIC_PAGE_W-1:0] act_dest,
    output wire [         `HIC_WSLOT_W:0] act_wtag,

    // holds, jobs and grace counts
    output wire             hold_valid,
    output wire [      1:0] hold_wait,
    output wire [CTX_W-1:0] hold_ctx,
    output wire             disp_valid,
    output wire             disp_keep,
    output wire             job_push,
    output wire             count_valid,
    output wire             count_frame,

    // DRAM pages of the entry frame and of the redirect destination
    input wire [`HIC_PAGE_W-1:0] entry_page,
    input wire [`HIC_PAGE_W-1:0] dest_page,

    // policy and configuration
    input wire                   promote_enable,
    input wire [            7:0] pol_promote_th,
    input wire [            7:0] epoch_low,
    input wire                   dq_ready,
    input wire                   job_room,
    input wire                   far_room,

    // registered outputs
    output wire                      dq_valid,
    output wire                      dq_write,
    output wire [   `HIC_LINE_W-1:0] dq_addr,
    output wire [    `HIC_TAG_W-1:0] dq_tag,
    output wire                      pc_valid,
    output wire [    `HIC_TAG_W-1:0] pc_tag,
    output wire [               1:0] pc_resp,
    output wire                      pc_zero,
    output wire                      hs_valid,
    output wire [   `HIC_PAGE_W-1:0] hs_page,
    output wire                      hot_valid,
    output wire [   `HIC_PAGE_W-1:0] hot_page,
    output wire                      mres_valid,
    output wire [         CTX_W-1:0] mres_ctx,
    output wire [     `HIC_OP_W-1:0] mres_code,
    output wire [     `HIC_OS_W-1:0] mres_status,
    output wire [`HIC_PAYLOAD_W-1:0] mres_entry,
    output wire                      dw_valid,
    output wire [`HIC_PAYLOAD_W-1:0] dw_entry,

    // demand line of a far page, queued for hic_far
    output wire                   far_push,
    output wire [`HIC_LINE_W-1:0] far_addr,

    // host line asking for a frame
    output wire frame_wanted,

    // error record and events
    output wire                  record_hit,
    output wire [`HIC_ERR_W-1:0] lane_rec,
    output wire                  zero_hit,
    output wire                  page_error_hit
);

  localparam integer InfoW = 24;
  localparam integer Entries = ENTRIES;
  localparam integer CtxW = CTX_W;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer KindW = `HIC_MK_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer StateW = 2;

  // ----------------------------------------------------------------------------
  // Dispatch outcomes
  // ----------------------------------------------------------------------------
  localparam integer OutcomeW = 4;
  localparam [OutcomeW-1:0] OutNone = 4'd0;
  localparam [OutcomeW-1:0] OutDemand = 4'd1;
  localparam [OutcomeW-1:0] OutRedirect = 4'd2;
  localparam [OutcomeW-1:0] OutZero = 4'd3;
  localparam [OutcomeW-1:0] OutMetaError = 4'd4;
  localparam [OutcomeW-1:0] OutPageError = 4'd5;
  localparam [OutcomeW-1:0] OutNotImpl = 4'd6;
  localparam [OutcomeW-1:0] OutFailed = 4'd7;
  localparam [OutcomeW-1:0] OutAllocTimeout = 4'd8;
  localparam [OutcomeW-1:0] OutHold = 4'd9;
  localparam [OutcomeW-1:0] OutStart = 4'd10;
  localparam [OutcomeW-1:0] OutJob = 4'd11;
  localparam [OutcomeW-1:0] OutFar = 4'd12;

  // line states
  localparam [StateW-1:0] LineIdle = 2'd0;
  localparam [StateW-1:0] LineInFlight = 2'd1;
  localparam [StateW-1:0] LineCopied = 2'd2;
  localparam [StateW-1:0] LineRedirected = 2'd3;

  // ACQUIRE found the page locked by another context
  localparam [`HIC_OS_W-1:0] OsLocked = 3'd6;

  // wait reasons of a held request
  localparam [1:0] WaitLine = 2'd0;
  localparam [1:0] WaitEntry = 2'd1;
  localparam [1:0] WaitAlloc = 2'd2;
  localparam [1:0] WaitNow = 2'd3;

  function automatic source_ok;
    input [KindW-1:0] mig_kind;
    input [`HIC_STATE_W-1:0] page_state;
    begin
      case (mig_kind)
        `HIC_MK_PROMOTE, `HIC_MK_EVACUATE, `HIC_MK_CHUNK_COMPACT:
        source_ok = (page_state == `HIC_ST_COMP);
        `HIC_MK_PROMOTE_ZERO: source_ok = (page_state == `HIC_ST_ZERO);
        `HIC_MK_DEMOTE, `HIC_MK_DEMOTE_FAR, `HIC_MK_FRAME_COMPACT:
        source_ok = (page_state == `HIC_ST_NEAR);
        `HIC_MK_PROMOTE_FAR: source_ok = (page_state == `HIC_ST_FAR);
        default: source_ok = 1'b0;
      endcase
    end
  endfunction

  function automatic copy_kind;
    input [KindW-1:0] mig_kind;
    begin
      copy_kind = (mig_kind == `HIC_MK_DEMOTE_FAR) || (mig_kind == `HIC_MK_PROMOTE_FAR) ||
          (mig_kind == `HIC_MK_FRAME_COMPACT);
    end
  endfunction

  function automatic promote_kind;
    input [KindW-1:0] mig_kind;
    begin
      promote_kind = (mig_kind == `HIC_MK_PROMOTE) || (mig_kind == `HIC_MK_PROMOTE_ZERO);
    end
  endfunction

  // outcome of a request served by its entry as if no lock were held
  function automatic [OutcomeW-1:0] served;
    input [`HIC_STATE_W-1:0] page_state;
    input is_write;
    begin
      case (page_state)
        `HIC_ST_NEAR: served = OutDemand;
        `HIC_ST_ZERO: served = is_write ? OutNotImpl : OutZero;
        `HIC_ST_COMP: served = OutNotImpl;
        `HIC_ST_FAR:  served = (FAR_EN != 0) ? OutFar : OutPageError;
        default:      served = OutPageError;
      endcase
    end
  endfunction

  // a request served at the source of a copy
  function automatic source_access;
    input [OutcomeW-1:0] served_outcome;
    begin
      source_access = (served_outcome == OutDemand) || (served_outcome == OutFar);
    end
  endfunction

  wire [`HIC_TAG_W-1:0] tag = dp_tag;
  wire [`HIC_LINE_W-1:0] line = dp_line;
  wire [LineW-1:0] page_line = line[LineW-1:0];
  wire [PageW-1:0] page = line[`HIC_LINE_W-1:LineW];
  wire [`HIC_LK_W-1:0] kind = dp_kind;
  wire [`HIC_OP_W-1:0] op = dp_op;
  wire [CtxW-1:0] ctx = dp_ctx;
  wire [KindW-1:0] mkind = dp_mkind;
  wire [`HIC_PAYLOAD_W-1:0] entry = dp_entry;
  wire [`HIC_PAYLOAD_W-1:0] new_entry = dp_new;
  wire [`HIC_STATE_W-1:0] state = entry[`HIC_E_STATE];
  wire write = tag[`HIC_TAG_WRITE];
  wire full = dp_full;
  wire miss = dp_miss;
  wire host = (op == `HIC_OP_HOST);
  wire entry_ok = (kind == `HIC_LK_OK);
  wire [Entries-1:0] lane_hit = hit;
  wire locked = |lane_hit;
  wire [KindW-1:0] lock_kind = view_kind;
  wire [StateW-1:0] line_state = view_state;
  wire in_frame = (line_state == LineCopied) || (line_state == LineRedirected);
  wire [`HIC_ADDR_W-1:0] host_addr = {line, {`HIC_LINE_IN_PAGE_W{1'b0}}};
  wire promote_wanted = promote_enable && (entry[`HIC_E_HEAT] >= pol_promote_th) && !disabled;

  reg [CtxW-1:0] lock_ctx;
  reg [OutcomeW-1:0] decided;
  reg [1:0] wait_reason;
  reg start_wanted;
  reg line_redirect;
  reg line_dirty;
  reg abort_set;
  reg count_write;
  reg install;
  reg unlock;
  reg cancel;
  reg fail;
  reg entry_write;
  reg report;
  reg [`HIC_OS_W-1:0] status;
  reg sample;

  // a promote that failed commits the error state
  wire failed_promote = promote_kind(op_kind) && (new_entry[`HIC_E_STATE] == `HIC_ST_ERROR);

  // a promote into a fenced frame commits only after a redirected write
  wire fenced_promote = promote_kind(op_kind) && (mkind == `HIC_MK_FENCED_PROMOTE);

  // a promote whose frame a host write reached keeps its lock in a pinned set
  wire pinned_wait = lane_hit[ctx] && promote_kind(op_kind) && op_wrote;

  // encode the entry found by the compare
  always @(*) begin : b_encode
    integer index;
    lock_ctx = {CtxW{1'b0}};
    for (index = 0; index < Entries; index = index + 1) begin
      if (lane_hit[index]) begin
        lock_ctx = lock_ctx | index[CtxW-1:0];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Decision
  // ----------------------------------------------------------------------------
  always @(*) begin
    decided       = OutNone;
    wait_reason   = WaitNow;
    start_wanted  = 1'b0;
    line_redirect = 1'b0;
    line_dirty    = 1'b0;
    abort_set     = 1'b0;
    count_write   = 1'b0;
    install       = 1'b0;
    unlock        = 1'b0;
    cancel        = 1'b0;
    fail          = 1'b0;
    entry_write   = 1'b0;
    report        = 1'b0;
    status        = `HIC_OS_OK;
    sample        = 1'b0;
    if (dp_valid && host) begin
      if (!entry_ok) begin
        decided = OutMetaError;
      end else if (flag_failed) begin
        decided = OutFailed;
      end else if (locked) begin
        if (promote_kind(lock_kind)) begin
          // A walker promote takes its lock before its frame is known, so its
          // requests wait for the commit as those of an evacuate do.
          if (!view_direct) begin
            decided     = OutHold;
            wait_reason = WaitEntry;
          end else if (in_frame) begin
            decided = OutRedirect;
          end else if (!write && lock_kind == `HIC_MK_PROMOTE_ZERO) begin
            decided = OutZero;
          end else if (write && full && line_state == LineIdle) begin
            decided       = OutRedirect;
            line_redirect = 1'b1;
          end else begin
            decided     = OutHold;
            wait_reason = WaitLine;
          end
        end else if (lock_kind == `HIC_MK_DEMOTE) begin
          // The demote reads the frame without line claims, so a write that
          // aborts it waits for the release to keep off a copy read in flight.
          abort_set = write && (served(state, write) == OutDemand);
          if (abort_set) begin
            decided     = OutHold;
            wait_reason = WaitEntry;
            // tell the context at once, so a demote that has not started
            // compressing is released without waiting for its turn
            report      = 1'b1;
            status      = `HIC_OS_ABORT;
          end else begin
            decided = served(state, write);
          end
        end else if (copy_kind(lock_kind)) begin
          if (write && view_final) begin
            decided     = OutHold;
            wait_reason = WaitEntry;
          end else if (write && line_state == LineInFlight) begin
            decided     = OutHold;
            wait_reason = WaitLine;
          end else begin
            decided     = served(state, write);
            line_dirty  = write && source_access(served(state, write));
            count_write = write && source_access(served(state, write));
          end
        end else begin
          decided     = OutHold;
          wait_reason = WaitEntry;
        end
      end else begin
        case (state)
          `HIC_ST_NEAR: begin
            decided = OutDemand;
            sample  = 1'b1;
          end
          `HIC_ST_ZERO: begin
            if (!write) begin
              decided = OutZero;
            end else if (can_start) begin
              start_wanted = 1'b1;
            end else if (flag_expired) begin
              decided = OutAllocTimeout;
            end else begin
              decided     = OutHold;
              wait_reason = WaitAlloc;
            end
          end
          `HIC_ST_COMP: begin
            sample = 1'b1;
            if (!write) begin
              if (promote_wanted && can_start) begin
                start_wanted = 1'b1;
              end else begin
                decided = OutJob;
              end
            end else if (can_start) begin
              start_wanted = 1'b1;
            end else if (flag_expired) begin
              decided = OutAllocTimeout;
            end else begin
              decided     = OutHold;
              wait_reason = WaitAlloc;
            end
          end
          `HIC_ST_FAR: begin
            decided = (FAR_EN != 0) ? OutFar : OutPageError;
            sample  = (FAR_EN != 0);
          end
          default: decided = OutPageError;
        endcase
      end
    end else if (dp_valid) begin
      report = (op != `HIC_OP_HEAT);
      case (op)
        `HIC_OP_ACQUIRE: begin
          // A broken dirty copy has just been made a pinned error entry, so
          // the move ends as it does for a pinned set.
          if (miss) begin
            status = `HIC_OS_MISS;
          end else if ((kind == `HIC_LK_PINNED) || (kind == `HIC_LK_UNCORR)) begin
            status = `HIC_OS_PINNED;
          end else if (!entry_ok || state > `HIC_ST_FAR) begin
            status = `HIC_OS_CHANGED;
          end else if (locked) begin
            status = OsLocked;
          end else if (op_busy || !source_ok(mkind, state)) begin
            status = `HIC_OS_CHANGED;
          end else begin
            install = 1'b1;
          end
        end
        `HIC_OP_COMMIT: begin
          if (miss) begin
            status = `HIC_OS_MISS;
          end else if ((kind == `HIC_LK_PINNED) && pinned_wait) begin
            // The frame holds acknowledged host writes and the old entry does
            // not, so the lock stays and the commit is issued again once a
            // way of the set is free. Requests held on a failed copy answer
            // SLVERR now instead of waiting for that way.
            status = `HIC_OS_WAIT;
            fail   = failed_promote;
          end else if (kind == `HIC_LK_PINNED) begin
            status = `HIC_OS_PINNED;
          end else if (!entry_ok || !lane_hit[ctx] || (state == `HIC_ST_ERROR)) begin
            // An entry in the error state is never replaced by a commit. A
            // pinned entry that lives only in the write-back buffer arrives
            // here with no way, so its entry write would land in another way.
            status = `HIC_OS_CHANGED;
          end else if (op_kind == `HIC_MK_DEMOTE && op_abort) begin
            status = `HIC_OS_ABORT;
            unlock = 1'b1;
          end else if (failed_promote && !op_wrote) begin
            // A failed promote enters the error state only once a host write
            // reached its frame, and is otherwise released with the page intact.
            status = `HIC_OS_ABORT;
            unlock = 1'b1;
            fail   = 1'b1;
          end else if (fenced_promote && !op_wrote) begin
            // The frame of a promote is fenced, and no host write reached it,
            // so the frame is given up and held requests replay on the page.
            status = `HIC_OS_ABORT;
            unlock = 1'b1;
          end else if (copy_kind(op_kind) && (op_dirty || op_writes)) begin
            status = `HIC_OS_CANCEL;
            cancel = 1'b1;
          end else begin
            unlock      = 1'b1;
            entry_write = 1'b1;
          end
        end
        `HIC_OP_RELEASE: begin
          if (!lane_hit[ctx]) begin
            status = `HIC_OS_CHANGED;
          end else begin
            // Only a failed promote answers its held requests with SLVERR. A
            // release for want of a frame replays them on the unchanged page.
            unlock = 1'b1;
            fail   = failed_promote;
          end
        end
        `HIC_OP_HEAT: begin
          entry_write = !miss && entry_ok && !locked && (state <= `HIC_ST_FAR);
        end
        default: report = 1'b0;
      endcase
    end
  end

  // A candidate that loses the start arbitration replays at once.
  wire start_here = start_lane;
  wire [OutcomeW-1:0] outcome = !start_wanted ? decided :
      (start_here && !write) ? OutStart : OutHold;
  wire [1:0] hold_reason = start_wanted ? WaitNow : wait_reason;

  assign start_request = start_wanted;

  // a host line that would start a promote if a frame were at hand
  assign frame_wanted = dp_valid && host && entry_ok && !flag_failed && !locked &&
      (((state == `HIC_ST_ZERO) && write) ||
      ((state == `HIC_ST_COMP) && (write || promote_wanted)));

  // ----------------------------------------------------------------------------
  // Table actions
  // ----------------------------------------------------------------------------
  wire promote_install = start_here;
  wire [KindW-1:0] promote_kind_value = (state == `HIC_ST_ZERO) ?
      `HIC_MK_PROMOTE_ZERO : `HIC_MK_PROMOTE;
  wire redirect_write = dp_valid && host && write && !start_wanted && (decided == OutRedirect);

  assign act_install = install || promote_install;
  assign act_release = unlock;
  assign act_redirect = line_redirect;
  assign act_dirty = line_dirty;
  assign act_abort = abort_set;
  assign act_count = count_write;
  assign act_cancel = cancel;
  assign act_fail = fail;
  assign act_wrote = redirect_write;
  // The context is chosen from registered state and the operation alone. An
  // operation acts on its own entry, a host line on a locked page acts only
  // on the lock found, and a host line on an unlocked page only installs the
  // spare entry. A line that wants a promote makes no other action, so the
  // fields of its install are selected before the start arbitration.
  assign act_direct = start_wanted;
  assign act_ctx = !host ? ctx : locked ? lock_ctx : spare_ctx;
  assign act_line = page_line;
  assign act_page = page;
  assign act_kind = start_wanted ? promote_kind_value : mkind;
  assign act_dest = start_wanted ? fd_frame : new_entry[`HIC_E_SLOT0];
  assign act_wtag = {tag[`HIC_TAG_PORT], tag[`HIC_WSLOT_W-1:0]};

  // ----------------------------------------------------------------------------
  // Holds, jobs and counts
  // ----------------------------------------------------------------------------
  assign hold_valid = (outcome == OutHold);
  assign hold_wait = hold_reason;
  assign hold_ctx = lock_ctx;
  assign disp_valid = dp_valid && host;
  assign disp_keep = (outcome == OutHold) && (hold_reason == WaitAlloc);
  assign job_push = (outcome == OutJob);
  assign count_valid = (outcome == OutDemand) || (outcome == OutRedirect) ||
      (outcome == OutStart) || (outcome == OutJob) || (outcome == OutFar);
  assign count_frame = (outcome == OutDemand) || (outcome == OutRedirect) || (outcome == OutFar);

  // ----------------------------------------------------------------------------
  // Far demand line
  // ----------------------------------------------------------------------------
  assign far_push = (outcome == OutFar);
  assign far_addr = {entry[`HIC_E_SLOT0], page_line};

  // ----------------------------------------------------------------------------
  // Heat update
  // ----------------------------------------------------------------------------
  wire [7:0] decayed;

  hic_heat_decay u_decay (
      .heat   (entry[`HIC_E_HEAT]),
      .stamp  (entry[`HIC_E_STAMP]),
      .epoch  (epoch_low),
      .decayed(decayed)
  );

  wire [7:0] heated = (decayed == 8'hFF) ? 8'hFF : decayed + 8'd1;
  wire [`HIC_PAYLOAD_W-1:0] heat_entry = {
    entry[`HIC_PAYLOAD_W-1:32], epoch_low, heated, entry[15:0]
  };

  // The sweep reads the DRAM copy of the table, which lags the cached heat
  // and decays before a pass comes round, so a far page that this update
  // makes hot is offered to hic_heat here.
  wire hot_far = (FAR_EN != 0) && dp_valid && (op == `HIC_OP_HEAT) && entry_write &&
      (state == `HIC_ST_FAR) && (heated >= pol_promote_th);

  // ----------------------------------------------------------------------------
  // Output registers
  // ----------------------------------------------------------------------------
  // Both frame addresses are summed outside this module, ahead of the
  // decision, so only a mux follows it. Summed here, synthesis shares one
  // adder behind a mux on its operands and puts the add after the decision.
  wire redirect = !start_wanted && (decided == OutRedirect);
  wire [`HIC_PAGE_W-1:0] dram_page = redirect ? dest_page : entry_page;
  wire demand = (outcome == OutDemand) || (outcome == OutRedirect);
  wire complete = (outcome == OutZero) || (outcome == OutMetaError) ||
      (outcome == OutPageError) || (outcome == OutNotImpl) || (outcome == OutFailed) ||
      (outcome == OutAllocTimeout);

  reg dq_valid_reg;
  reg dq_write_reg;
  reg [`HIC_LINE_W-1:0] dq_addr_reg;
  reg [`HIC_TAG_W-1:0] dq_tag_reg;
  reg pc_valid_reg;
  reg [`HIC_TAG_W-1:0] pc_tag_reg;
  reg [1:0] pc_resp_reg;
  reg pc_zero_reg;
  reg hs_valid_reg;
  reg [PageW-1:0] hs_page_reg;
  reg hot_valid_reg;
  reg [PageW-1:0] hot_page_reg;
  reg mres_valid_reg;
  reg [CtxW-1:0] mres_ctx_reg;
  reg [`HIC_OP_W-1:0] mres_code_reg;
  reg [`HIC_OS_W-1:0] mres_status_reg;
  reg [`HIC_PAYLOAD_W-1:0] mres_entry_reg;
  reg dw_valid_reg;
  reg [`HIC_PAYLOAD_W-1:0] dw_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dq_valid_reg    <= 1'b0;
      dq_write_reg    <= 1'b0;
      dq_addr_reg     <= {`HIC_LINE_W{1'b0}};
      dq_tag_reg      <= {`HIC_TAG_W{1'b0}};
      pc_valid_reg    <= 1'b0;
      pc_tag_reg      <= {`HIC_TAG_W{1'b0}};
      pc_resp_reg     <= `HIC_RESP_OKAY;
      pc_zero_reg     <= 1'b0;
      hs_valid_reg    <= 1'b0;
      hs_page_reg     <= {PageW{1'b0}};
      hot_valid_reg   <= 1'b0;
      hot_page_reg    <= {PageW{1'b0}};
      mres_valid_reg  <= 1'b0;
      mres_ctx_reg    <= {CtxW{1'b0}};
      mres_code_reg   <= `HIC_OP_HOST;
      mres_status_reg <= `HIC_OS_OK;
      mres_entry_reg  <= {`HIC_PAYLOAD_W{1'b0}};
      dw_valid_reg    <= 1'b0;
      dw_entry_reg    <= {`HIC_PAYLOAD_W{1'b0}};
    end else begin
      dq_valid_reg   <= demand;
      pc_valid_reg   <= complete;
      hs_valid_reg   <= sample;
      hot_valid_reg  <= hot_far;
      mres_valid_reg <= report;
      dw_valid_reg   <= entry_write;
      if (demand) begin
        dq_write_reg <= write;
        dq_addr_reg  <= {dram_page, page_line};
        dq_tag_reg   <= tag;
      end
      if (complete) begin
        pc_tag_reg  <= tag;
        pc_resp_reg <= (outcome == OutZero) ? `HIC_RESP_OKAY : `HIC_RESP_SLVERR;
        pc_zero_reg <= (outcome == OutZero);
      end
      if (sample) begin
        hs_page_reg <= page;
      end
      if (hot_far) begin
        hot_page_reg <= page;
      end
      if (report) begin
        mres_ctx_reg    <= host ? lock_ctx : ctx;
        mres_code_reg   <= op;
        mres_status_reg <= status;
        mres_entry_reg  <= entry;
      end
      if (entry_write) begin
        dw_entry_reg <= (op == `HIC_OP_HEAT) ? heat_entry : new_entry;
      end
    end
  end

  assign dq_valid    = dq_valid_reg;
  assign dq_write    = dq_write_reg;
  assign dq_addr     = dq_addr_reg;
  assign dq_tag      = dq_tag_reg;
  assign pc_valid    = pc_valid_reg;
  assign pc_tag      = pc_tag_reg;
  assign pc_resp     = pc_resp_reg;
  assign pc_zero     = pc_zero_reg;
  assign hs_valid    = hs_valid_reg;
  assign hs_page     = hs_page_reg;
  assign hot_valid   = hot_valid_reg;
  assign hot_page    = hot_page_reg;
  assign mres_valid  = mres_valid_reg;
  assign mres_ctx    = mres_ctx_reg;
  assign mres_code   = mres_code_reg;
  assign mres_status = mres_status_reg;
  assign mres_entry  = mres_entry_reg;
  assign dw_valid    = dw_valid_reg;
  assign dw_entry    = dw_entry_reg;

  // Zero and error completions need no room downstream.
  assign dp_ready    = dq_ready && job_room && far_room;

  // ----------------------------------------------------------------------------
  // Error record and events
  // ----------------------------------------------------------------------------
  // The AXI ID is not carried past hic_port. Every record carries the host tag
  // in its ID field, and hic_port resolves it to the burst's ID.
  wire timeout_record = (outcome == OutAllocTimeout);
  wire [InfoW-1:0] info = timeout_record ? {InfoW{1'b0}} : {{(InfoW - `HIC_STATE_W) {1'b0}}, state};

  assign record_hit = (outcome == OutNotImpl) || timeout_record;
  assign zero_hit = (outcome == OutZero);
  assign page_error_hit = (outcome == OutPageError);
  assign lane_rec = {
    timeout_record ? `HIC_EC_ALLOC_TO : `HIC_EC_NOT_IMPL,
    tag,
    tag[`HIC_TAG_PORT],
    write,
    `HIC_RESP_SLVERR,
    host_addr,
    info
  };

endmodule
