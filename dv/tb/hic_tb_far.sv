// ============================================================================
// hic_tb_far.sv : far-memory slave behind the far port
// ============================================================================

module hic_tb_far
  import hic_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  7:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  7:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic         arvalid,
    output logic         arready,
    output logic [  7:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  typedef struct {
    bit [7:0]        id;
    longint unsigned addr;
    int              beats;
    longint unsigned ready_at;
  } far_pend_t;

  bit [255:0] far_mem[longint unsigned];
  far_pend_t rd_pend[$];
  far_pend_t wr_pend[$];
  int beat;

  // --------------------------------------------------------------------------
  // Slave
  // --------------------------------------------------------------------------
  // The far tier carries no traffic in this landing, so every request counts
  // as activity and the test reports it. The slave still answers it so that
  // the block does not hang on a stray request.
  always @(posedge clk) begin
    far_pend_t p;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      beat    <= 0;
      rd_pend.delete();
      wr_pend.delete();
    end else begin
      if (awvalid || wvalid || arvalid) far_active_cycles++;

      if (rvalid && rready) begin
        if (rlast) begin
          rvalid <= 1'b0;
          beat   <= 0;
          void'(rd_pend.pop_front());
        end else begin
          beat <= beat + 1;
        end
      end else if (!rvalid && rd_pend.size() > 0 && rd_pend[0].ready_at <= cycle) begin
        rid <= rd_pend[0].id;
        rdata <= far_mem.exists(
            rd_pend[0].addr + longint'(beat)
        ) ? far_mem[rd_pend[0].addr+longint'(beat)] : '0;
        rresp <= RESP_OKAY;
        rlast <= (beat == rd_pend[0].beats - 1);
        rvalid <= 1'b1;
      end
      if (rvalid && rready && !rlast) begin
        rdata <= far_mem.exists(
            rd_pend[0].addr + longint'(beat) + 1
        ) ? far_mem[rd_pend[0].addr+longint'(beat)+1] : '0;
        rlast <= (beat + 1 == rd_pend[0].beats - 1);
      end
      if (arvalid && arready) begin
        p.id = arid;
        p.addr = longint'(araddr[39:5]);
        p.beats = int'(arlen) + 1;
        p.ready_at = cycle + 40;
        rd_pend.push_back(p);
      end

      if (bvalid && bready) bvalid <= 1'b0;
      else if (!bvalid && wr_pend.size() > 0 && wr_pend[0].beats == 0) begin
        bid    <= wr_pend[0].id;
        bresp  <= RESP_OKAY;
        bvalid <= 1'b1;
        void'(wr_pend.pop_front());
      end
      if (awvalid && awready) begin
        p.id = awid;
        p.addr = longint'(awaddr[39:5]);
        p.beats = -1;
        wr_pend.push_back(p);
      end
      if (wvalid && wready) begin
        foreach (wr_pend[i]) begin
          if (wr_pend[i].beats != 0) begin
            far_mem[wr_pend[i].addr] = wdata;
            wr_pend[i].addr++;
            if (wlast) wr_pend[i].beats = 0;
            break;
          end
        end
      end

      awready <= 1'b1;
      wready  <= 1'b1;
      arready <= 1'b1;
    end
  end

endmodule
