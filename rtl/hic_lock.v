// ============================================================================
// hic_lock.v : post-lookup dispatch of demand requests
// ============================================================================

`include "hic_defs.vh"

module hic_lock #(
    parameter integer ERR_DROP_W = 3
) (
    input wire clk,
    input wire rst_n,

    // dispatch from the bank pipelines
    input  wire [               `HIC_MC_BANKS-1:0] dp_valid,
    input  wire [    `HIC_MC_BANKS*`HIC_TAG_W-1:0] dp_tag,
    input  wire [   `HIC_MC_BANKS*`HIC_LINE_W-1:0] dp_line,
    input  wire [     `HIC_MC_BANKS*`HIC_LK_W-1:0] dp_kind,
    input  wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dp_entry,
    output wire [               `HIC_MC_BANKS-1:0] dp_ready,

    // demand queue to hic_arb
    output wire [            `HIC_MC_BANKS-1:0] dq_valid,
    output wire [            `HIC_MC_BANKS-1:0] dq_write,
    output wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] dq_addr,
    output wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] dq_tag,
    input  wire [            `HIC_MC_BANKS-1:0] dq_ready,

    // completions to hic_port
    output wire [           `HIC_MC_BANKS-1:0] pc_valid,
    output wire [`HIC_MC_BANKS*`HIC_TAG_W-1:0] pc_tag,
    output wire [         2*`HIC_MC_BANKS-1:0] pc_resp,
    output wire [           `HIC_MC_BANKS-1:0] pc_zero,

    // configuration
    input wire [`HIC_PAGE_W-1:0] cfg_mgd_base,

    // error log lane and events
    output wire                    err_valid,
    output wire [  `HIC_ERR_W-1:0] err_rec,
    output wire [  ERR_DROP_W-1:0] err_drop,
    output wire [`HIC_MC_BANK_W:0] ev_zero_rd,
    output wire [`HIC_MC_BANK_W:0] ev_err_page
);

  localparam integer Lanes = `HIC_MC_BANKS;
  localparam integer CountW = `HIC_MC_BANK_W + 1;
  localparam integer InfoW = 24;

  // ----------------------------------------------------------------------------
  // Dispatch outcomes
  // ----------------------------------------------------------------------------
  localparam integer OutcomeW = 3;
  localparam [OutcomeW-1:0] OutDemand = 3'd0;
  localparam [OutcomeW-1:0] OutZero = 3'd1;
  localparam [OutcomeW-1:0] OutMetaError = 3'd2;
  localparam [OutcomeW-1:0] OutPageError = 3'd3;
  localparam [OutcomeW-1:0] OutNotImpl = 3'd4;

  wire [           Lanes-1:0] zero_hit;
  wire [           Lanes-1:0] page_error_hit;
  wire [           Lanes-1:0] not_impl_hit;
  wire [Lanes*`HIC_ERR_W-1:0] lane_rec;

  // ----------------------------------------------------------------------------
  // Per-lane decode and output registers
  // ----------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
      wire [    `HIC_TAG_W-1:0] tag = dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W];
      wire [   `HIC_LINE_W-1:0] line = dp_line[lane*`HIC_LINE_W+:`HIC_LINE_W];
      wire [     `HIC_LK_W-1:0] kind = dp_kind[lane*`HIC_LK_W+:`HIC_LK_W];
      wire [`HIC_PAYLOAD_W-1:0] entry = dp_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W];
      wire [  `HIC_STATE_W-1:0] state = entry[`HIC_E_STATE];
      wire [    `HIC_IDX_W-1:0] frame = entry[`HIC_E_SLOT0];
      wire                      write = tag[`HIC_TAG_WRITE];
      wire [   `HIC_PAGE_W-1:0] dram_page = cfg_mgd_base + frame;
      wire [   `HIC_ADDR_W-1:0] host_addr = {line, {`HIC_LINE_IN_PAGE_W{1'b0}}};
      wire [         InfoW-1:0] info = {{(InfoW - `HIC_STATE_W) {1'b0}}, state};

      reg  [      OutcomeW-1:0] outcome;

      reg                       dq_valid_reg;
      reg                       dq_write_reg;
      reg  [   `HIC_LINE_W-1:0] dq_addr_reg;
      reg  [    `HIC_TAG_W-1:0] dq_tag_reg;
      reg                       pc_valid_reg;
      reg  [    `HIC_TAG_W-1:0] pc_tag_reg;
      reg  [               1:0] pc_resp_reg;
      reg                       pc_zero_reg;

      // state decode
      always @(*) begin
        if (kind != `HIC_LK_OK) begin
          outcome = OutMetaError;
        end else begin
          case (state)
            `HIC_ST_NEAR: outcome = OutDemand;
            `HIC_ST_ZERO: outcome = write ? OutNotImpl : OutZero;
            `HIC_ST_COMP: outcome = OutNotImpl;
            `HIC_ST_FAR:  outcome = OutNotImpl;
            default:      outcome = OutPageError;
          endcase
        end
      end

      assign zero_hit[lane] = dp_valid[lane] && (outcome == OutZero);
      assign page_error_hit[lane] = dp_valid[lane] && (outcome == OutPageError);
      assign not_impl_hit[lane] = dp_valid[lane] && (outcome == OutNotImpl);

      // The AXI ID is not carried past hic_port, so the record carries zero there.
      assign lane_rec[lane*`HIC_ERR_W+:`HIC_ERR_W] = {
        `HIC_EC_NOT_IMPL,
        {`HIC_ID_W{1'b0}},
        tag[`HIC_TAG_PORT],
        write,
        `HIC_RESP_SLVERR,
        host_addr,
        info
      };

      // route
      always @(posedge clk) begin
        if (!rst_n) begin
          dq_valid_reg <= 1'b0;
          dq_write_reg <= 1'b0;
          dq_addr_reg  <= {`HIC_LINE_W{1'b0}};
          dq_tag_reg   <= {`HIC_TAG_W{1'b0}};
          pc_valid_reg <= 1'b0;
          pc_tag_reg   <= {`HIC_TAG_W{1'b0}};
          pc_resp_reg  <= `HIC_RESP_OKAY;
          pc_zero_reg  <= 1'b0;
        end else begin
          dq_valid_reg <= dp_valid[lane] && (outcome == OutDemand);
          pc_valid_reg <= dp_valid[lane] && (outcome != OutDemand);
          if (dp_valid[lane] && (outcome == OutDemand)) begin
            dq_write_reg <= write;
            dq_addr_reg  <= {dram_page, line[`HIC_LINE_IN_PAGE_W-1:0]};
            dq_tag_reg   <= tag;
          end
          if (dp_valid[lane] && (outcome != OutDemand)) begin
            pc_tag_reg  <= tag;
            pc_resp_reg <= (outcome == OutZero) ? `HIC_RESP_OKAY : `HIC_RESP_SLVERR;
            pc_zero_reg <= (outcome == OutZero);
          end
        end
      end

      assign dq_valid[lane]                         = dq_valid_reg;
      assign dq_write[lane]                         = dq_write_reg;
      assign dq_addr[lane*`HIC_LINE_W+:`HIC_LINE_W] = dq_addr_reg;
      assign dq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]    = dq_tag_reg;
      assign pc_valid[lane]                         = pc_valid_reg;
      assign pc_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]    = pc_tag_reg;
      assign pc_resp[lane*2+:2]                     = pc_resp_reg;
      assign pc_zero[lane]                          = pc_zero_reg;

      // Zero and error completions need no room downstream.
      assign dp_ready[lane]                         = dq_ready[lane];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Error record and event counts
  // ----------------------------------------------------------------------------
  reg     [`HIC_ERR_W-1:0] record_next;
  reg     [    CountW-1:0] drop_count;
  reg     [    CountW-1:0] zero_count;
  reg     [    CountW-1:0] page_error_count;
  integer                  index;

  // The lowest lane wins the record and the others count as dropped.
  wire    [     Lanes-1:0] extra_hit = not_impl_hit & (not_impl_hit - 1'b1);

  always @(*) begin
    record_next      = {`HIC_ERR_W{1'b0}};
    drop_count       = {CountW{1'b0}};
    zero_count       = {CountW{1'b0}};
    page_error_count = {CountW{1'b0}};
    for (index = Lanes - 1; index >= 0; index = index - 1) begin
      if (not_impl_hit[index]) begin
        record_next = lane_rec[index*`HIC_ERR_W+:`HIC_ERR_W];
      end
      drop_count       = drop_count + {{(CountW - 1) {1'b0}}, extra_hit[index]};
      zero_count       = zero_count + {{(CountW - 1) {1'b0}}, zero_hit[index]};
      page_error_count = page_error_count + {{(CountW - 1) {1'b0}}, page_error_hit[index]};
    end
  end

  // A drop lane narrower than the count saturates, so a one-bit lane is a
  // pulse for one or more dropped records.
  localparam integer WideW = ERR_DROP_W + CountW;
  localparam [WideW-1:0] DropMax = (1 << ERR_DROP_W) - 1;

  wire [WideW-1:0] drop_wide = {{ERR_DROP_W{1'b0}}, drop_count};
  wire [ERR_DROP_W-1:0] drop_saturated = (drop_wide > DropMax) ?
      {ERR_DROP_W{1'b1}} : drop_wide[ERR_DROP_W-1:0];

  reg err_valid_reg;
  reg [`HIC_ERR_W-1:0] err_rec_reg;
  reg [ERR_DROP_W-1:0] err_drop_reg;
  reg [CountW-1:0] ev_zero_rd_reg;
  reg [CountW-1:0] ev_err_page_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg   <= 1'b0;
      err_rec_reg     <= {`HIC_ERR_W{1'b0}};
      err_drop_reg    <= {ERR_DROP_W{1'b0}};
      ev_zero_rd_reg  <= {CountW{1'b0}};
      ev_err_page_reg <= {CountW{1'b0}};
    end else begin
      err_valid_reg   <= |not_impl_hit;
      err_rec_reg     <= record_next;
      err_drop_reg    <= drop_saturated;
      ev_zero_rd_reg  <= zero_count;
      ev_err_page_reg <= page_error_count;
    end
  end

  assign err_valid   = err_valid_reg;
  assign err_rec     = err_rec_reg;
  assign err_drop    = err_drop_reg;
  assign ev_zero_rd  = ev_zero_rd_reg;
  assign ev_err_page = ev_err_page_reg;

endmodule
