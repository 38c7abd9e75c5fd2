// ============================================================================
// hic_comp.v : four LZ4 block compressors with job routing
// ============================================================================

`include "hic_defs.vh"

module hic_comp #(
    parameter integer ENGINES = 4,
    parameter integer CTX_W   = `HIC_CTX_W
) (
    input wire clk,
    input wire rst_n,

    // job start
    input  wire             cj_valid,
    output wire             cj_ready,
    input  wire [CTX_W-1:0] cj_ctx,

    // input lines
    input  wire             ci_valid,
    output wire             ci_ready,
    input  wire [CTX_W-1:0] ci_ctx,
    input  wire [    511:0] ci_data,

    // output lines
    output wire             co_valid,
    input  wire             co_ready,
    output wire [CTX_W-1:0] co_ctx,
    output wire [      5:0] co_index,
    output wire [    511:0] co_data,

    // job end
    output wire                        cs_valid,
    output wire [           CTX_W-1:0] cs_ctx,
    output wire [       `HIC_CS_W-1:0] cs_status,
    output wire [`HIC_BLOCK_LEN_W-1:0] cs_length,

    // cancel
    input wire             cx_valid,
    input wire [CTX_W-1:0] cx_ctx
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer CtxW = CTX_W;
  localparam integer IndexW = 6;
  localparam integer DataW = 512;
  localparam integer StatusW = `HIC_CS_W;
  localparam integer LengthW = `HIC_BLOCK_LEN_W;
  localparam integer EngineW = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  integer                       start_engine;
  integer                       out_engine;
  integer                       pending_engine;
  integer                       status_engine;

  // --------------------------------------------------------------------------
  // Engines
  // --------------------------------------------------------------------------
  wire    [        ENGINES-1:0] free;
  wire    [        ENGINES-1:0] in_bound;
  wire    [   ENGINES*CtxW-1:0] in_ctx;
  wire    [        ENGINES-1:0] out_bound;
  wire    [   ENGINES*CtxW-1:0] out_ctx;
  wire    [        ENGINES-1:0] start;
  wire    [        ENGINES-1:0] in_cancel;
  wire    [        ENGINES-1:0] out_cancel;
  wire    [        ENGINES-1:0] line_valid;
  wire    [        ENGINES-1:0] line_ready;
  wire    [        ENGINES-1:0] out_valid;
  wire    [        ENGINES-1:0] out_ready;
  wire    [ ENGINES*IndexW-1:0] out_index;
  wire    [  ENGINES*DataW-1:0] out_data;
  wire    [        ENGINES-1:0] status_valid;
  wire    [        ENGINES-1:0] status_grant;
  wire    [ENGINES*StatusW-1:0] status;
  wire    [ENGINES*LengthW-1:0] length;

  genvar unit;
  generate
    for (unit = 0; unit < ENGINES; unit = unit + 1) begin : g_engine
      hic_comp_engine #(
          .CTX_W(CTX_W)
      ) u_engine (
          .clk           (clk),
          .rst_n         (rst_n),
          .m_free        (free[unit]),
          .m_in_bound    (in_bound[unit]),
          .m_in_ctx      (in_ctx[unit*CtxW+:CtxW]),
          .s_start       (start[unit]),
          .s_start_ctx   (cj_ctx),
          .s_in_cancel   (in_cancel[unit]),
          .m_out_bound   (out_bound[unit]),
          .m_out_ctx     (out_ctx[unit*CtxW+:CtxW]),
          .s_out_cancel  (out_cancel[unit]),
          .s_line_valid  (line_valid[unit]),
          .s_line_ready  (line_ready[unit]),
          .s_line_data   (ci_data),
          .m_out_valid   (out_valid[unit]),
          .m_out_ready   (out_ready[unit]),
          .m_out_index   (out_index[unit*IndexW+:IndexW]),
          .m_out_data    (out_data[unit*DataW+:DataW]),
          .m_status_valid(status_valid[unit]),
          .m_status_grant(status_grant[unit]),
          .m_status      (status[unit*StatusW+:StatusW]),
          .m_length      (length[unit*LengthW+:LengthW])
      );

      assign line_valid[unit] = ci_valid && in_bound[unit] && !in_cancel[unit] &&
          (in_ctx[unit*CtxW+:CtxW] == ci_ctx);
      assign in_cancel[unit] = cx_valid && in_bound[unit] && (in_ctx[unit*CtxW+:CtxW] == cx_ctx);
      assign out_cancel[unit] = cx_valid && out_bound[unit] && (out_ctx[unit*CtxW+:CtxW] == cx_ctx);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Job start
  // --------------------------------------------------------------------------
  // The lowest free engine takes the job
  reg [ENGINES-1:0] start_pick;
  reg               start_found;

  always @(*) begin
    start_pick  = {ENGINES{1'b0}};
    start_found = 1'b0;
    for (start_engine = 0; start_engine < ENGINES; start_engine = start_engine + 1) begin
      if (free[start_engine] && !start_found) begin
        start_pick[start_engine] = 1'b1;
        start_found = 1'b1;
      end
    end
  end

  assign cj_ready = start_found;
  assign start    = start_pick & {ENGINES{cj_valid}};
  assign ci_ready = |(line_valid & line_ready);

  // --------------------------------------------------------------------------
  // Output lines
  // --------------------------------------------------------------------------
  // The data of a line is the read register of its engine's line RAM, read
  // in the cycle of the load. It holds until that engine's next take, which
  // comes only with the next load, so a line never changes under a waiting
  // co_valid. A cancel drops the line of its job.
  reg                co_valid_reg;
  reg  [   CtxW-1:0] co_ctx_reg;
  reg  [ IndexW-1:0] co_index_reg;
  reg  [EngineW-1:0] co_engine_reg;

  wire               co_cancel = cx_valid && (cx_ctx == co_ctx_reg);
  wire               co_take = co_valid && co_ready;
  wire               out_load = !co_valid_reg || co_take || co_cancel;
  wire [ENGINES-1:0] out_request = out_valid & ~out_cancel;
  wire [ENGINES-1:0] out_grant;
  reg  [   CtxW-1:0] out_ctx_mux;
  reg  [ IndexW-1:0] out_index_mux;
  reg  [EngineW-1:0] out_engine_mux;

  hic_rr_arb #(
      .N(ENGINES)
  ) u_out_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (out_request),
      .advance(out_load && (out_request != {ENGINES{1'b0}})),
      .grant  (out_grant)
  );

  always @(*) begin
    out_ctx_mux = {CtxW{1'b0}};
    out_index_mux = {IndexW{1'b0}};
    out_engine_mux = {EngineW{1'b0}};
    for (out_engine = 0; out_engine < ENGINES; out_engine = out_engine + 1) begin
      if (out_grant[out_engine]) begin
        out_ctx_mux    = out_ctx[out_engine*CtxW+:CtxW];
        out_index_mux  = out_index[out_engine*IndexW+:IndexW];
        out_engine_mux = out_engine[EngineW-1:0];
      end
    end
  end

  assign out_ready = out_grant & {ENGINES{out_load}};

  always @(posedge clk) begin
    if (!rst_n) begin
      co_valid_reg <= 1'b0;
    end else if (out_load) begin
      co_valid_reg <= (out_request != {ENGINES{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (out_load && (out_request != {ENGINES{1'b0}})) begin
      co_ctx_reg    <= out_ctx_mux;
      co_index_reg  <= out_index_mux;
      co_engine_reg <= out_engine_mux;
    end
  end

  assign co_valid = co_valid_reg && !co_cancel;
  assign co_ctx   = co_ctx_reg;
  assign co_index = co_index_reg;
  assign co_data  = out_data[co_engine_reg*DataW+:DataW];

  // --------------------------------------------------------------------------
  // Job end
  // --------------------------------------------------------------------------
  // A status granted in the cycle of a cancel of its job is dropped, so a
  // cancel never meets a status that is already on its way out. A status also
  // waits while the last line of its job sits in the output register.
  reg  [ENGINES-1:0] line_pending;
  wire [ENGINES-1:0] status_request = status_valid & ~out_cancel & ~line_pending;

  always @(*) begin
    for (pending_engine = 0; pending_engine < ENGINES; pending_engine = pending_engine + 1) begin
      line_pending[pending_engine] = co_valid_reg &&
          (co_ctx_reg == out_ctx[pending_engine*CtxW+:CtxW]);
    end
  end
  wire [ENGINES-1:0] status_pick;

  hic_rr_arb #(
      .N(ENGINES)
  ) u_status_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (status_request),
      .advance(|status_request),
      .grant  (status_pick)
  );

  assign status_grant = status_pick;

  reg               cs_valid_reg;
  reg [   CtxW-1:0] cs_ctx_reg;
  reg [StatusW-1:0] cs_status_reg;
  reg [LengthW-1:0] cs_length_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cs_valid_reg <= 1'b0;
    end else begin
      cs_valid_reg <= |status_request;
    end
  end

  reg [   CtxW-1:0] status_ctx_mux;
  reg [StatusW-1:0] status_mux;
  reg [LengthW-1:0] length_mux;

  always @(*) begin
    status_ctx_mux = {CtxW{1'b0}};
    status_mux     = {StatusW{1'b0}};
    length_mux     = {LengthW{1'b0}};
    for (status_engine = 0; status_engine < ENGINES; status_engine = status_engine + 1) begin
      if (status_pick[status_engine]) begin
        status_ctx_mux = out_ctx[status_engine*CtxW+:CtxW];
        status_mux     = status[status_engine*StatusW+:StatusW];
        length_mux     = length[status_engine*LengthW+:LengthW];
      end
    end
  end

  always @(posedge clk) begin
    if (|status_request) begin
      cs_ctx_reg    <= status_ctx_mux;
      cs_status_reg <= status_mux;
      cs_length_reg <= length_mux;
    end
  end

  assign cs_valid  = cs_valid_reg;
  assign cs_ctx    = cs_ctx_reg;
  assign cs_status = cs_status_reg;
  assign cs_length = cs_length_reg;

endmodule
