// ============================================================================
// hic_tb_dram.sv : behavioral DRAM slave behind one master port
// ============================================================================

module hic_tb_dram
  import hic_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  7:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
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
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  7:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready,
    // line of the response on R and B, for the monitor
    output logic [ 33:0] r_line,
    output logic [ 33:0] b_line,
    output logic [511:0] b_data,
    output logic [ 63:0] b_strb
);

  typedef struct {
    bit [7:0]        id;
    longint unsigned line;
    longint unsigned ready_at;
    bit [1:0]        resp;
    bit [511:0]      data;
    bit [63:0]       strb;
    bit              gated;
  } pend_t;

  pend_t rd_pend[$];
  pend_t aw_pend[$];
  pend_t wr_pend[$];
  pend_t w_beats[$];
  bit rd_id_busy[256];
  bit wr_id_busy[256];

  function automatic int latency();
    return (dram_lat_min >= dram_lat_max) ? dram_lat_min :
        $urandom_range(dram_lat_max, dram_lat_min);
  endfunction

  // --------------------------------------------------------------------------
  // Read responses
  // --------------------------------------------------------------------------
  // Any ready entry may go next, so responses reorder across IDs.
  task automatic read_response();
    int pick;
    int n;
    begin
      if (rvalid && rready) begin
        rd_id_busy[rid] = 1'b0;
        if (dram_rd_inflight.exists(longint'(r_line))) begin
          if (dram_rd_inflight[longint'(r_line)] <= 1) dram_rd_inflight.delete(longint'(r_line));
          else dram_rd_inflight[longint'(r_line)]--;
        end
      end
      if (!rvalid || rready) begin
        n = 0;
        pick = -1;
        foreach (rd_pend[i]) begin
          if (rd_pend[i].ready_at <= cycle && !(dram_hold_on && rd_pend[i].line >= dram_hold_lo &&
                                                rd_pend[i].line <= dram_hold_hi)) begin
            n++;
            if ($urandom_range(n - 1) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          rid <= rd_pend[pick].id;
          r_line <= rd_pend[pick].line[33:0];
          rresp <= rd_pend[pick].resp;
          rdata <= (rd_pend[pick].resp == RESP_OKAY) ? dram_peek(
              rd_pend[pick].line
          ) : random_line();
          rlast <= 1'b1;
          rvalid <= 1'b1;
          rd_pend.delete(pick);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------
  // The write lands when its response is offered, and a write answered with
  // SLVERR leaves the line unchanged.
  task automatic write_response();
    int pick;
    int n;
    begin
      if (bvalid && bready) begin
        wr_id_busy[bid] = 1'b0;
        if (dram_wr_inflight.exists(longint'(b_line))) begin
          if (dram_wr_inflight[longint'(b_line)] <= 1) dram_wr_inflight.delete(longint'(b_line));
          else dram_wr_inflight[longint'(b_line)]--;
        end
      end
      if (!bvalid || bready) begin
        n = 0;
        pick = -1;
        foreach (wr_pend[i]) begin
          if (wr_pend[i].ready_at <= cycle && !(dram_wr_hold_on && wr_pend[i].line >= dram_wr_hold_lo &&
                                                wr_pend[i].line <= dram_wr_hold_hi &&
                                                int'(wr_pend[i].line & 63) >= dram_wr_hold_offset) &&
              !(wr_pend[i].gated && dram_gate_closed))
          begin
            n++;
            if ($urandom_range(n - 1) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          bid    <= wr_pend[pick].id;
          b_line <= wr_pend[pick].line[33:0];
          b_data <= wr_pend[pick].data;
          b_strb <= wr_pend[pick].strb;
          bresp  <= wr_pend[pick].resp;
          bvalid <= 1'b1;
          if (wr_pend[pick].resp == RESP_OKAY)
            dram_poke(wr_pend[pick].line, wr_pend[pick].data, wr_pend[pick].strb);
          wr_pend.delete(pick);
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    pend_t p;
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rd_pend.delete();
      aw_pend.delete();
      wr_pend.delete();
      w_beats.delete();
      for (int i = 0; i < 256; i++) begin
        rd_id_busy[i] = 1'b0;
        wr_id_busy[i] = 1'b0;
      end
    end else begin
      read_response();
      write_response();

      // read address
      if (arvalid && arready) begin
        p.id = arid;
        p.line = longint'(araddr[39:6]);
        p.ready_at = cycle + longint'(latency()) - 1;
        p.resp = dram_inject(p.line, 1'b0, arid);
        if (arlen != 0 || arsize != 3'd6 || arburst != BURST_INCR || araddr[5:0] != 0)
          tb_fail($sformatf(
                  "m%0d AR id %02x addr %010x len %0d size %0d burst %0d is not a line read",
                  PORT,
                  arid,
                  araddr,
                  arlen,
                  arsize,
                  arburst
                  ));
        if (rd_id_busy[arid])
          tb_fail($sformatf(
                  "m%0d AR id %02x reused while a read with that id is outstanding", PORT, arid));
        if (dram_wr_inflight.exists(p.line))
          tb_fail($sformatf("m%0d AR line %09x while a write to it is in flight", PORT, p.line));
        rd_id_busy[arid] = 1'b1;
        if (dram_rd_inflight.exists(p.line)) dram_rd_inflight[p.line]++;
        else dram_rd_inflight[p.line] = 1;
        rd_pend.push_back(p);
        dram_reads++;
        if (dram_read_count_on) begin
          if (dram_read_count.exists(p.line)) dram_read_count[p.line]++;
          else dram_read_count[p.line] = 1;
        end
      end

      // write address and data
      if (awvalid && awready) begin
        p.id   = awid;
        p.line = longint'(awaddr[39:6]);
        p.resp = RESP_OKAY;
        if (awlen != 0 || awsize != 3'd6 || awburst != BURST_INCR || awaddr[5:0] != 0)
          tb_fail($sformatf(
                  "m%0d AW id %02x addr %010x len %0d size %0d burst %0d is not a line write",
                  PORT,
                  awid,
                  awaddr,
                  awlen,
                  awsize,
                  awburst
                  ));
        if (wr_id_busy[awid])
          tb_fail($sformatf(
                  "m%0d AW id %02x reused while a write with that id is outstanding", PORT, awid));
        if (dram_wr_inflight.exists(p.line) || dram_rd_inflight.exists(p.line))
          tb_fail($sformatf(
                  "m%0d AW line %09x while another access to it is in flight", PORT, p.line));
        wr_id_busy[awid] = 1'b1;
        if (dram_wr_inflight.exists(p.line)) dram_wr_inflight[p.line]++;
        else dram_wr_inflight[p.line] = 1;
        aw_pend.push_back(p);
      end
      if (wvalid && wready) begin
        p.data = wdata;
        p.strb = wstrb;
        if (!wlast) tb_fail($sformatf("m%0d W beat without WLAST", PORT));
        w_beats.push_back(p);
      end
      while (aw_pend.size() > 0 && w_beats.size() > 0) begin
        p = aw_pend.pop_front();
        p.data = w_beats[0].data;
        p.strb = w_beats[0].strb;
        void'(w_beats.pop_front());
        p.ready_at = cycle + longint'(latency()) - 1;
        p.resp = dram_inject(p.line, 1'b1, p.id);
        p.gated = 1'b0;
        if (dram_gate_armed && p.id[7:6] == 2'b11 && p.line >= dram_gate_lo &&
            p.line <= dram_gate_hi) begin
          if (dram_gate_writes.exists(p.line)) dram_gate_writes[p.line]++;
          else dram_gate_writes[p.line] = 1;
          dram_gate_log_line.push_back(p.line);
          dram_gate_log_cycle.push_back(cycle);
          p.gated = dram_gate_closed && int'(dram_gate_writes[p.line]) >= dram_gate_from;
        end
        wr_pend.push_back(p);
        dram_writes++;
      end

      arready <= $urandom_range(99) < dram_ar_ready_pct;
      awready <= $urandom_range(99) < dram_aw_ready_pct;
      wready  <= $urandom_range(99) < dram_w_ready_pct;
    end
  end

endmodule
