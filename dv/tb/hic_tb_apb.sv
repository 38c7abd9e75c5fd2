// ============================================================================
// hic_tb_apb.sv : APB4 requester for the register port
// ============================================================================

module hic_tb_apb
  import hic_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  int wait_cycles;

  always @(posedge clk) begin
    apb_req_t r;
    if (!rst_n) begin
      wait_cycles <= 0;
      psel    <= 1'b0;
      penable <= 1'b0;
      pstrb   <= 4'hF;
      pprot   <= 3'b000;
    end else if (psel && penable) begin
      wait_cycles <= pready ? 0 : wait_cycles + 1;
      if (wait_cycles >= 4) tb_fail($sformatf("APB access to %03x took more than 4 cycles", paddr));
      if (pready) begin
        apb_rdata  = prdata;
        apb_slverr = pslverr;
        apb_done   = 1'b1;
        psel    <= 1'b0;
        penable <= 1'b0;
        last_progress = cycle;
      end
    end else if (psel) begin
      penable <= 1'b1;
    end else if (apb_q.size() > 0) begin
      r = apb_q.pop_front();
      psel   <= 1'b1;
      pwrite <= r.write;
      paddr  <= r.addr;
      pwdata <= r.data;
      pstrb  <= r.write ? r.strb : 4'h0;
      apb_done = 1'b0;
    end
  end

endmodule
