// ============================================================================
// hic_arb_credit.v : outstanding-transaction budget of one master direction
// ============================================================================

`include "hic_defs.vh"

module hic_arb_credit #(
    parameter integer CLASSES      = 2,
    parameter integer TOTAL        = 64,
    parameter integer META_RESERVE = 4,
    parameter integer MIG_RESERVE  = 4
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               take,
    input  wire [           `HIC_CLASS_W-1:0] take_class,
    input  wire                               give,
    input  wire [           `HIC_CLASS_W-1:0] give_class,
    output reg  [                CLASSES-1:0] available,
    output wire [CLASSES*$clog2(TOTAL+1)-1:0] outstanding,
    output wire [        $clog2(TOTAL+1)-1:0] shared_used
);

  localparam integer CountW = $clog2(TOTAL + 1);
  localparam integer Shared = TOTAL - META_RESERVE - MIG_RESERVE;

  // ----------------------------------------------------------------------------
  // Reserved share of each class
  // ----------------------------------------------------------------------------
  function automatic [CountW-1:0] reserve_of(input [`HIC_CLASS_W-1:0] class_index);
    begin
      if (class_index == `HIC_CLASS_META) begin
        reserve_of = META_RESERVE[CountW-1:0];
      end else if (class_index == `HIC_CLASS_MIG) begin
        reserve_of = MIG_RESERVE[CountW-1:0];
      end else begin
        reserve_of = {CountW{1'b0}};
      end
    end
  endfunction

  reg [CountW-1:0] outstanding_reg[0:CLASSES-1];
  reg [CountW-1:0] shared_used_reg;
  reg [CountW-1:0] take_count;
  reg [CountW-1:0] give_count;
  reg [CountW-1:0] take_reserve;
  reg [CountW-1:0] give_reserve;

  wire same_class = take && give && (take_class == give_class);
  wire shared_free = (shared_used_reg != Shared[CountW-1:0]);
  wire shared_take = take && !same_class && (take_count >= take_reserve);
  wire shared_give = give && !same_class && (give_count > give_reserve);

  // ----------------------------------------------------------------------------
  // Eligibility and selected counts
  // ----------------------------------------------------------------------------
  always @(*) begin : credit_select
    integer index;
    take_count   = {CountW{1'b0}};
    give_count   = {CountW{1'b0}};
    take_reserve = {CountW{1'b0}};
    give_reserve = {CountW{1'b0}};
    for (index = 0; index < CLASSES; index = index + 1) begin
      available[index] = (outstanding_reg[index] < reserve_of(index[`HIC_CLASS_W-1:0])) ||
          shared_free;
      if (take_class == index[`HIC_CLASS_W-1:0]) begin
        take_count   = outstanding_reg[index];
        take_reserve = reserve_of(index[`HIC_CLASS_W-1:0]);
      end
      if (give_class == index[`HIC_CLASS_W-1:0]) begin
        give_count   = outstanding_reg[index];
        give_reserve = reserve_of(index[`HIC_CLASS_W-1:0]);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Counters
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin : credit_count
    integer index;
    if (!rst_n) begin
      for (index = 0; index < CLASSES; index = index + 1) begin
        outstanding_reg[index] <= {CountW{1'b0}};
      end
      shared_used_reg <= {CountW{1'b0}};
    end else begin
      for (index = 0; index < CLASSES; index = index + 1) begin
        if (!same_class && take && take_class == index[`HIC_CLASS_W-1:0]) begin
          outstanding_reg[index] <= outstanding_reg[index] + 1'b1;
        end else if (!same_class && give && give_class == index[`HIC_CLASS_W-1:0]) begin
          outstanding_reg[index] <= outstanding_reg[index] - 1'b1;
        end
      end
      if (shared_take && !shared_give) begin
        shared_used_reg <= shared_used_reg + 1'b1;
      end else if (shared_give && !shared_take) begin
        shared_used_reg <= shared_used_reg - 1'b1;
      end
    end
  end

  genvar position;
  generate
    for (position = 0; position < CLASSES; position = position + 1) begin : g_out
      assign outstanding[position*CountW+:CountW] = outstanding_reg[position];
    end
  endgenerate

  assign shared_used = shared_used_reg;

endmodule
