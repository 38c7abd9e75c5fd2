// ============================================================================
// hic_tb_host.sv : host AXI4 master driving one slave port
// ============================================================================

module hic_tb_host
  import hic_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic [  7:0] awid,
    output logic [ 39:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awlock,
    output logic         awvalid,
    input  logic         awready,
    output logic [511:0] wdata,
    output logic [ 63:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic         bvalid,
    output logic         bready,
    output logic [  7:0] arid,
    output logic [ 39:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arlock,
    output logic         arvalid,
    input  logic         arready,
    input  logic         rvalid,
    output logic         rready
);

  int ar_gap;
  int aw_gap;
  int w_allowed;

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    host_req_t r;
    if (!rst_n) begin
      arvalid <= 1'b0;
      ar_gap  <= 0;
    end else if (!arvalid || arready) begin
      if (ar_gap > 0) begin
        arvalid <= 1'b0;
        ar_gap  <= ar_gap - 1;
      end else if ((PORT == 0 && ar_q0.size() > 0) || (PORT == 1 && ar_q1.size() > 0)) begin
        r = (PORT == 0) ? ar_q0.pop_front() : ar_q1.pop_front();
        presented++;
        arid    <= r.id;
        araddr  <= r.addr;
        arlen   <= r.len;
        arsize  <= r.size;
        arburst <= r.burst;
        arlock  <= r.lock;
        arvalid <= 1'b1;
        ar_gap  <= r.gap;
      end else begin
        arvalid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write address
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    host_req_t r;
    if (!rst_n) begin
      awvalid <= 1'b0;
      aw_gap  <= 0;
    end else if (!awvalid || awready) begin
      if (aw_gap > 0) begin
        awvalid <= 1'b0;
        aw_gap  <= aw_gap - 1;
      end else if ((PORT == 0 && aw_q0.size() > 0) || (PORT == 1 && aw_q1.size() > 0)) begin
        r = (PORT == 0) ? aw_q0.pop_front() : aw_q1.pop_front();
        presented++;
        awid    <= r.id;
        awaddr  <= r.addr;
        awlen   <= r.len;
        awsize  <= r.size;
        awburst <= r.burst;
        awlock  <= r.lock;
        awvalid <= 1'b1;
        aw_gap  <= r.gap;
      end else begin
        awvalid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------
  // Beats of a burst are offered once its AW has been accepted, or at any
  // time when the test lets write data run ahead of the address.
  always @(posedge clk) begin
    host_beat_t b;
    int allowed;
    if (!rst_n) begin
      wvalid    <= 1'b0;
      w_allowed <= 0;
    end else begin
      allowed = w_allowed + ((awvalid && awready) ? 1 : 0);
      if (wvalid && wready && wlast) allowed--;
      if (!wvalid || wready) begin
        if ((allowed > 0 || w_early[PORT]) &&
            ((PORT == 0 && w_q0.size() > 0) || (PORT == 1 && w_q1.size() > 0)) &&
            $urandom_range(
                99
            ) >= w_gap_pct[PORT]) begin
          b = (PORT == 0) ? w_q0.pop_front() : w_q1.pop_front();
          wdata  <= b.data;
          wstrb  <= b.strb;
          wlast  <= b.last;
          wvalid <= 1'b1;
        end else begin
          wvalid <= 1'b0;
        end
      end
      w_allowed <= allowed;
    end
  end

  // --------------------------------------------------------------------------
  // Response readies
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
      bready <= 1'b0;
    end else begin
      rready <= $urandom_range(99) < rready_pct[PORT];
      bready <= $urandom_range(99) < bready_pct[PORT];
    end
  end

endmodule
