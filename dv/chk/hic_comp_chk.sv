// ============================================================================
// hic_comp_chk.sv : compressor job handshake and ordering checks
// ============================================================================

`include "hic_defs.vh"

module hic_comp_chk #(
    parameter integer ENGINES = 4,
    parameter integer CTX_W   = `HIC_CTX_W
) (
    input wire clk,
    input wire rst_n,

    input wire             cj_valid,
    input wire             cj_ready,
    input wire [CTX_W-1:0] cj_ctx,

    input wire             ci_valid,
    input wire             ci_ready,
    input wire [CTX_W-1:0] ci_ctx,
    input wire [    511:0] ci_data,

    input wire             co_valid,
    input wire             co_ready,
    input wire [CTX_W-1:0] co_ctx,
    input wire [      5:0] co_index,
    input wire [    511:0] co_data,

    input wire                        cs_valid,
    input wire [           CTX_W-1:0] cs_ctx,
    input wire [       `HIC_CS_W-1:0] cs_status,
    input wire [`HIC_BLOCK_LEN_W-1:0] cs_length,

    input wire             cx_valid,
    input wire [CTX_W-1:0] cx_ctx,

    input wire [      ENGINES-1:0] in_bound,
    input wire [ENGINES*CTX_W-1:0] in_ctx,
    input wire [      ENGINES-1:0] out_bound,
    input wire [ENGINES*CTX_W-1:0] out_ctx
);

  // Every engine holds up to two jobs, one taking input and one giving output
  wire [2*ENGINES-1:0] bound = {out_bound, in_bound};
  wire [2*ENGINES*CTX_W-1:0] ctx = {out_ctx, in_ctx};

  localparam int Contexts = 1 << CTX_W;
  localparam int LastIndex = `HIC_BLOCK_MAX / 64 - 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Live jobs
  // --------------------------------------------------------------------------
  logic [Contexts-1:0] live;
  logic [6:0] next_index[Contexts];

  wire cancel_live = cx_valid && live[cx_ctx] && !(cs_valid && cs_ctx == cx_ctx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      if (cs_valid) live[cs_ctx] <= 1'b0;
      if (cancel_live) live[cx_ctx] <= 1'b0;
      if (cj_valid && cj_ready) begin
        live[cj_ctx] <= 1'b1;
        next_index[cj_ctx] <= '0;
      end
      if (co_valid && co_ready) next_index[co_ctx] <= next_index[co_ctx] + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  logic reset_held = 1'b0;
  always_ff @(posedge clk) reset_held <= !rst_n;

  no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !co_valid && !cs_valid);
  no_valid_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !co_valid && !cs_valid);
  outputs_known :
  assert property (!$isunknown({cj_ready, ci_ready, co_valid, cs_valid}));

  // The copier withdraws the offer of a demote cancelled by a host write, so
  // an offer may fall without a handshake but is never replaced.
  cj_hold :
  assert property (cj_valid && !cj_ready |=> !cj_valid || $stable(cj_ctx));
  cj_new_context :
  assert property (cj_valid && cj_ready |-> !live[cj_ctx]);

  ci_hold :
  assert property (ci_valid && !ci_ready && !(cx_valid && cx_ctx == ci_ctx) |=> ci_valid && $stable(
      ci_ctx
  ) && $stable(
      ci_data
  ));
  ci_live :
  assert property (ci_valid |-> live[ci_ctx]);
  ci_not_in_cancel :
  assert property (ci_valid && cx_valid && cx_ctx == ci_ctx |-> !ci_ready);

  co_hold :
  assert property (co_valid && !co_ready |=> (cx_valid && cx_ctx == $past(
      co_ctx
  )) || (co_valid && $stable(
      co_ctx
  ) && $stable(
      co_index
  ) && $stable(
      co_data
  )));
  co_live :
  assert property (co_valid |-> live[co_ctx]);
  co_in_order :
  assert property (co_valid |-> {1'b0, co_index} == next_index[co_ctx]);
  co_index_range :
  assert property (co_valid |-> 32'(co_index) <= LastIndex);
  co_not_in_cancel :
  assert property (co_valid |-> !(cx_valid && cx_ctx == co_ctx));

  cs_live :
  assert property (cs_valid |-> live[cs_ctx]);
  cs_status_legal :
  assert property (cs_valid |-> cs_status == `HIC_CS_BLOCK || cs_status == `HIC_CS_ZERO ||
      cs_status == `HIC_CS_INCOMP);
  cs_block_length :
  assert property (cs_valid && cs_status == `HIC_CS_BLOCK |->
      cs_length != '0 && 32'(cs_length) <= `HIC_BLOCK_MAX &&
      32'(next_index[cs_ctx]) * 64 >= 32'(cs_length) &&
      32'(next_index[cs_ctx]) * 64 < 32'(cs_length) + 64);
  cs_zero_no_lines :
  assert property (cs_valid && cs_status == `HIC_CS_ZERO |-> next_index[cs_ctx] == '0);
  cs_incomp_lines :
  assert property (cs_valid && cs_status == `HIC_CS_INCOMP |->
      32'(next_index[cs_ctx]) == LastIndex + 1);
  cs_after_lines :
  assert property (cs_valid |-> !(co_valid && co_ctx == cs_ctx));

  // --------------------------------------------------------------------------
  // Engines
  // --------------------------------------------------------------------------
  // Each rule walks every engine slot inside one assertion, which costs far
  // less in Verilator than one assertion per slot pair.
  function automatic logic context_shared(input logic [2*ENGINES-1:0] held,
                                          input logic [2*ENGINES*CTX_W-1:0] contexts);
    context_shared = 1'b0;
    for (int first = 0; first < 2 * ENGINES; first++) begin
      for (int second = first + 1; second < 2 * ENGINES; second++) begin
        if (held[first] && held[second] &&
            contexts[first*CTX_W+:CTX_W] == contexts[second*CTX_W+:CTX_W]) begin
          context_shared = 1'b1;
        end
      end
    end
  endfunction

  function automatic logic job_dead(input logic [2*ENGINES-1:0] held,
                                    input logic [2*ENGINES*CTX_W-1:0] contexts,
                                    input logic [Contexts-1:0] jobs);
    job_dead = 1'b0;
    for (int slot = 0; slot < 2 * ENGINES; slot++) begin
      if (held[slot] && !jobs[contexts[slot*CTX_W+:CTX_W]]) job_dead = 1'b1;
    end
  endfunction

  engine_context_unique :
  assert property (!context_shared(bound, ctx))
  else $error("two engine slots hold one context, bound %b", bound);
  engine_job_live :
  assert property (!job_dead(bound, ctx, live))
  else $error("an engine slot holds a context with no live job, bound %b", bound);

endmodule

`ifndef HIC_GLS_COMP
bind hic_comp hic_comp_chk #(
    .ENGINES(ENGINES),
    .CTX_W  (CTX_W)
) u_comp_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cj_valid (cj_valid),
    .cj_ready (cj_ready),
    .cj_ctx   (cj_ctx),
    .ci_valid (ci_valid),
    .ci_ready (ci_ready),
    .ci_ctx   (ci_ctx),
    .ci_data  (ci_data),
    .co_valid (co_valid),
    .co_ready (co_ready),
    .co_ctx   (co_ctx),
    .co_index (co_index),
    .co_data  (co_data),
    .cs_valid (cs_valid),
    .cs_ctx   (cs_ctx),
    .cs_status(cs_status),
    .cs_length(cs_length),
    .cx_valid (cx_valid),
    .cx_ctx   (cx_ctx),
    .in_bound (in_bound),
    .in_ctx   (in_ctx),
    .out_bound(out_bound),
    .out_ctx  (out_ctx)
);
`endif
