// ============================================================================
// hic_decomp.v : four LZ4 block decompressors
// ============================================================================

`include "hic_defs.vh"

module hic_decomp #(
    parameter integer ENGINES = 4,
    parameter integer JOB_W   = `HIC_JOB_W
) (
    input wire clk,
    input wire rst_n,

    // job start
    input  wire                        xj_valid,
    output wire                        xj_ready,
    input  wire [           JOB_W-1:0] xj_job,
    input  wire [`HIC_BLOCK_LEN_W-1:0] xj_length,
    input  wire                        xj_demand,
    output wire                        xj_spare,
    input  wire [      (1<<JOB_W)-1:0] xj_urgent,

    // block lines
    input  wire                   xi_valid,
    output wire                   xi_ready,
    input  wire [      JOB_W-1:0] xi_job,
    input  wire [`HIC_DATA_W-1:0] xi_data,

    // page lines
    output wire                           xo_valid,
    input  wire                           xo_ready,
    output wire [              JOB_W-1:0] xo_job,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] xo_line,
    output wire [        `HIC_DATA_W-1:0] xo_data,

    // job end
    output wire                  xs_valid,
    output wire [     JOB_W-1:0] xs_job,
    output wire                  xs_ok,
    output wire [`HIC_MAL_W-1:0] xs_reason
);

  localparam integer Engines = ENGINES;
  localparam integer EngineW = $clog2(ENGINES);

  // ----------------------------------------------------------------------------
  // Engine ownership
  // ----------------------------------------------------------------------------
  reg  [      Engines-1:0] busy_reg;
  reg  [      Engines-1:0] demand_reg;
  reg  [Engines*JOB_W-1:0] job_reg;

  wire [      Engines-1:0] free = ~busy_reg;
  wire                     free_any;
  wire [      EngineW-1:0] free_index;

  hic_prio_enc #(
      .N(Engines),
      .W(EngineW)
  ) u_free_pick (
      .in   (free),
      .found(free_any),
      .index(free_index)
  );

  wire [Engines-1:0] free_lowest = free_any ? ({{(Engines - 1) {1'b0}}, 1'b1} << free_index) :
      {Engines{1'b0}};
  wire free_second = |(free & ~free_lowest);

  // A walker job never takes the last free engine, which stays for a demand job.
  assign xj_ready = xj_demand ? free_any : free_second;
  assign xj_spare = free_second;
  wire job_take = xj_valid && xj_ready;

  wire [Engines-1:0] start = job_take ? free_lowest : {Engines{1'b0}};

  // ----------------------------------------------------------------------------
  // Input register and routing
  // ----------------------------------------------------------------------------
  reg in_valid_reg;
  reg [JOB_W-1:0] in_job_reg;
  reg [`HIC_DATA_W-1:0] in_data_reg;

  wire [Engines-1:0] in_hit;
  wire [Engines-1:0] line_ready;
  wire in_take = |(in_hit & line_ready);
  assign xi_ready = !in_valid_reg || in_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else if (xi_ready) begin
      in_valid_reg <= xi_valid;
    end
  end

  always @(posedge clk) begin
    if (xi_valid && xi_ready) begin
      in_job_reg  <= xi_job;
      in_data_reg <= xi_data;
    end
  end

  // ----------------------------------------------------------------------------
  // Engines
  // ----------------------------------------------------------------------------
  wire [Engines-1:0] out_valid;
  wire [Engines-1:0] out_pop;
  wire [Engines*`HIC_LINE_IN_PAGE_W-1:0] out_index;
  wire [Engines*`HIC_DATA_W-1:0] out_data;
  wire [Engines-1:0] exec_idle;
  wire [Engines-1:0] parse_finished;
  wire [Engines-1:0] parse_failed;
  wire [Engines*`HIC_MAL_W-1:0] parse_reason;

  genvar engine;
  generate
    for (engine = 0; engine < Engines; engine = engine + 1) begin : g_engine
      wire         rec_valid;
      wire         rec_ready;
      wire [127:0] rec_literals;
      wire [  4:0] rec_count;
      wire [ 12:0] rec_match;
      wire [ 11:0] rec_offset;

      assign in_hit[engine] = in_valid_reg && busy_reg[engine] &&
          (job_reg[engine*JOB_W+:JOB_W] == in_job_reg);

      hic_decomp_parse u_parse (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (start[engine]),
          .start_length  (xj_length),
          .s_line_valid  (in_hit[engine]),
          .s_line_ready  (line_ready[engine]),
          .s_line_data   (in_data_reg),
          .m_rec_valid   (rec_valid),
          .m_rec_ready   (rec_ready),
          .m_rec_literals(rec_literals),
          .m_rec_count   (rec_count),
          .m_rec_match   (rec_match),
          .m_rec_offset  (rec_offset),
          .finished      (parse_finished[engine]),
          .failed        (parse_failed[engine]),
          .reason        (parse_reason[engine*`HIC_MAL_W+:`HIC_MAL_W])
      );

      hic_decomp_exec u_exec (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (start[engine]),
          .s_rec_valid   (rec_valid),
          .s_rec_ready   (rec_ready),
          .s_rec_literals(rec_literals),
          .s_rec_count   (rec_count),
          .s_rec_match   (rec_match),
          .s_rec_offset  (rec_offset),
          .m_line_valid  (out_valid[engine]),
          .m_line_ready  (out_pop[engine]),
          .m_line_index  (out_index[engine*`HIC_LINE_IN_PAGE_W+:`HIC_LINE_IN_PAGE_W]),
          .m_line_data   (out_data[engine*`HIC_DATA_W+:`HIC_DATA_W]),
          .idle          (exec_idle[engine])
      );
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Output line register, urgent engines first
  // ----------------------------------------------------------------------------
  // The line data is the read register of the granted engine's line RAM, read
  // in the cycle of the load, and it holds until that engine's next take.
  reg                            xo_valid_reg;
  reg  [              JOB_W-1:0] xo_job_reg;
  reg  [`HIC_LINE_IN_PAGE_W-1:0] xo_line_reg;
  reg  [            EngineW-1:0] xo_engine_reg;

  wire [            Engines-1:0] out_demand = out_valid & demand_reg & busy_reg;
  wire [            Engines-1:0] out_request = (|out_demand) ? out_demand : (out_valid & busy_reg);
  wire [            Engines-1:0] out_grant;
  wire                           xo_load = !xo_valid_reg || xo_ready;

  hic_rr_arb #(
      .N(Engines)
  ) u_out_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (out_request),
      .advance(xo_load),
      .grant  (out_grant)
  );

  assign out_pop = xo_load ? out_grant : {Engines{1'b0}};

  reg     [            EngineW-1:0] grant_index;
  reg     [              JOB_W-1:0] grant_job;
  reg     [`HIC_LINE_IN_PAGE_W-1:0] grant_line;
  integer                           pick;
  always @(*) begin
    grant_index = {EngineW{1'b0}};
    grant_job   = {JOB_W{1'b0}};
    grant_line  = {`HIC_LINE_IN_PAGE_W{1'b0}};
    for (pick = 0; pick < Engines; pick = pick + 1) begin
      if (out_grant[pick]) begin
        grant_index = pick[EngineW-1:0];
        grant_job   = job_reg[pick*JOB_W+:JOB_W];
        grant_line  = out_index[pick*`HIC_LINE_IN_PAGE_W+:`HIC_LINE_IN_PAGE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      xo_valid_reg <= 1'b0;
    end else if (xo_load) begin
      xo_valid_reg <= |out_request;
    end
  end

  always @(posedge clk) begin
    if (xo_load && |out_request) begin
      xo_job_reg    <= grant_job;
      xo_line_reg   <= grant_line;
      xo_engine_reg <= grant_index;
    end
  end

  assign xo_valid = xo_valid_reg;
  assign xo_job   = xo_job_reg;
  assign xo_line  = xo_line_reg;
  assign xo_data  = out_data[xo_engine_reg*`HIC_DATA_W+:`HIC_DATA_W];

  // ----------------------------------------------------------------------------
  // Job end, one a cycle
  // ----------------------------------------------------------------------------
  wire [Engines-1:0] line_held;
  wire [Engines-1:0] end_request;
  genvar held;
  generate
    for (held = 0; held < Engines; held = held + 1) begin : g_end
      assign line_held[held] = xo_valid_reg && (xo_engine_reg == held);
      assign end_request[held] = busy_reg[held] && !start[held] && parse_finished[held] &&
          exec_idle[held] && !line_held[held];
    end
  endgenerate

  wire               end_any;
  wire [EngineW-1:0] end_index;

  hic_prio_enc #(
      .N(Engines),
      .W(EngineW)
  ) u_end_pick (
      .in   (end_request),
      .found(end_any),
      .index(end_index)
  );

  wire [Engines-1:0] end_grant = end_any ? ({{(Engines - 1) {1'b0}}, 1'b1} << end_index) :
      {Engines{1'b0}};

  reg xs_valid_reg;
  reg [JOB_W-1:0] xs_job_reg;
  reg xs_ok_reg;
  reg [`HIC_MAL_W-1:0] xs_reason_reg;

  reg [JOB_W-1:0] end_job;
  reg end_failed;
  reg [`HIC_MAL_W-1:0] end_reason;
  integer ending;
  always @(*) begin
    end_job    = {JOB_W{1'b0}};
    end_failed = 1'b0;
    end_reason = `HIC_MAL_NONE;
    for (ending = 0; ending < Engines; ending = ending + 1) begin
      if (end_grant[ending]) begin
        end_job    = job_reg[ending*JOB_W+:JOB_W];
        end_failed = parse_failed[ending];
        end_reason = parse_reason[ending*`HIC_MAL_W+:`HIC_MAL_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      xs_valid_reg  <= 1'b0;
      xs_job_reg    <= {JOB_W{1'b0}};
      xs_ok_reg     <= 1'b0;
      xs_reason_reg <= `HIC_MAL_NONE;
    end else begin
      xs_valid_reg  <= |end_request;
      xs_job_reg    <= end_job;
      xs_ok_reg     <= !end_failed;
      xs_reason_reg <= end_failed ? end_reason : `HIC_MAL_NONE;
    end
  end

  assign xs_valid  = xs_valid_reg;
  assign xs_job    = xs_job_reg;
  assign xs_ok     = xs_ok_reg;
  assign xs_reason = xs_reason_reg;

  // ----------------------------------------------------------------------------
  // Engine state
  // ----------------------------------------------------------------------------
  // A walker job that takes over held host requests after its start is
  // raised here, so its lines stop waiting behind background lines.
  reg [Engines-1:0] raise;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < Engines; slot = slot + 1) begin
      raise[slot] = busy_reg[slot] && xj_urgent[job_reg[slot*JOB_W+:JOB_W]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= {Engines{1'b0}};
      demand_reg <= {Engines{1'b0}};
      job_reg    <= {(Engines * JOB_W) {1'b0}};
    end else begin
      for (slot = 0; slot < Engines; slot = slot + 1) begin
        if (start[slot]) begin
          busy_reg[slot]             <= 1'b1;
          demand_reg[slot]           <= xj_demand;
          job_reg[slot*JOB_W+:JOB_W] <= xj_job;
        end else begin
          if (end_grant[slot]) begin
            busy_reg[slot] <= 1'b0;
          end
          if (raise[slot]) begin
            demand_reg[slot] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
