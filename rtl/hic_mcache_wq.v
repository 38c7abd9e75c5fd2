// ============================================================================
// hic_mcache_wq.v : bank entry write queue with forwarding
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_wq #(
    parameter integer SETS = `HIC_MC_SETS
) (
    input wire clk,
    input wire rst_n,

    // write decided in the dispatch stage
    input wire                      s_push_valid,
    input wire [  $clog2(SETS)-1:0] s_push_set,
    input wire [ `HIC_MC_WAY_W-1:0] s_push_way,
    input wire [`HIC_PAYLOAD_W-1:0] s_push_payload,

    // error entry from the write-back buffer
    input  wire                      s_pin_valid,
    input  wire [  $clog2(SETS)-1:0] s_pin_set,
    input  wire [ `HIC_MC_WAY_W-1:0] s_pin_way,
    input  wire [`HIC_PAYLOAD_W-1:0] s_pin_payload,
    output wire                      s_pin_ready,

    // entry rewritten by the lock table, replaces a queued older write
    input wire                      s_update_valid,
    input wire [  $clog2(SETS)-1:0] s_update_set,
    input wire [ `HIC_MC_WAY_W-1:0] s_update_way,
    input wire [`HIC_PAYLOAD_W-1:0] s_update_payload,

    // head, issued into the pipeline and popped at its data write
    output wire                     m_room,
    output wire                     m_head_valid,
    output wire [ $clog2(SETS)-1:0] m_head_set,
    output wire [`HIC_MC_WAY_W-1:0] m_head_way,
    output wire [ `HIC_ENTRY_W-1:0] m_head_codeword,
    input  wire                     s_issue,
    input  wire                     s_pop,

    // forwarding to the dispatch stage
    input  wire [  $clog2(SETS)-1:0] s_lookup_set,
    input  wire [ `HIC_MC_WAY_W-1:0] s_lookup_way,
    output reg                       m_fwd_hit,
    output reg  [`HIC_PAYLOAD_W-1:0] m_fwd_payload,

    output wire m_busy
);

  localparam integer SetW = $clog2(SETS);
  localparam integer WayW = `HIC_MC_WAY_W;
  localparam integer PayloadW = `HIC_PAYLOAD_W;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  // Entry 0 is the head. An entry stays until its write reaches the data RAM,
  // so a lookup that read the RAM earlier still finds it for forwarding.
  reg [1:0] valid_reg;
  reg [SetW-1:0] set_reg[0:1];
  reg [WayW-1:0] way_reg[0:1];
  reg [PayloadW-1:0] payload_reg[0:1];
  reg issued_reg;

  hic_entry_enc u_enc (
      .payload(payload_reg[0]),
      .entry  (m_head_codeword)
  );

  assign m_room       = !valid_reg[1];
  assign m_head_valid = valid_reg[0] && !issued_reg;
  assign m_head_set   = set_reg[0];
  assign m_head_way   = way_reg[0];
  assign m_busy       = |valid_reg;

  // --------------------------------------------------------------------------
  // Forwarding, younger entry first
  // --------------------------------------------------------------------------
  always @(*) begin
    m_fwd_hit     = 1'b0;
    m_fwd_payload = payload_reg[0];
    if (valid_reg[0] && (set_reg[0] == s_lookup_set) && (way_reg[0] == s_lookup_way)) begin
      m_fwd_hit = 1'b1;
    end
    if (valid_reg[1] && (set_reg[1] == s_lookup_set) && (way_reg[1] == s_lookup_way)) begin
      m_fwd_hit     = 1'b1;
      m_fwd_payload = payload_reg[1];
    end
  end

  // --------------------------------------------------------------------------
  // Push and pop
  // --------------------------------------------------------------------------
  wire pin_accept = s_pin_valid && !s_push_valid && !valid_reg[1];
  wire push = s_push_valid || pin_accept;
  wire [SetW-1:0] push_set = s_push_valid ? s_push_set : s_pin_set;
  wire [WayW-1:0] push_way = s_push_valid ? s_push_way : s_pin_way;
  wire [PayloadW-1:0] push_payload = s_push_valid ? s_push_payload : s_pin_payload;
  wire [1:0] shifted = s_pop ? {1'b0, valid_reg[1]} : valid_reg;
  wire push_to_head = push && !shifted[0];
  wire push_to_tail = push && shifted[0];

  assign s_pin_ready = pin_accept;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= 2'b00;
      issued_reg <= 1'b0;
    end else begin
      valid_reg <= shifted | {push_to_tail, push_to_head};
      if (s_pop) begin
        issued_reg <= 1'b0;
      end else if (s_issue) begin
        issued_reg <= 1'b1;
      end
    end
  end

  // A queued write of a way that the lock table rewrites would land after
  // the rewrite, so it takes the new payload instead.
  wire [1:0] update_hit;

  assign update_hit[0] = s_update_valid && valid_reg[0] && (set_reg[0] == s_update_set) &&
      (way_reg[0] == s_update_way);
  assign update_hit[1] = s_update_valid && valid_reg[1] && (set_reg[1] == s_update_set) &&
      (way_reg[1] == s_update_way);

  // storage
  always @(posedge clk) begin
    if (push_to_head) begin
      set_reg[0]     <= push_set;
      way_reg[0]     <= push_way;
      payload_reg[0] <= push_payload;
    end else if (s_pop) begin
      set_reg[0]     <= set_reg[1];
      way_reg[0]     <= way_reg[1];
      payload_reg[0] <= update_hit[1] ? s_update_payload : payload_reg[1];
    end else if (update_hit[0]) begin
      payload_reg[0] <= s_update_payload;
    end
    if (push_to_tail) begin
      set_reg[1]     <= push_set;
      way_reg[1]     <= push_way;
      payload_reg[1] <= push_payload;
    end else if (update_hit[1]) begin
      payload_reg[1] <= s_update_payload;
    end
  end

endmodule
