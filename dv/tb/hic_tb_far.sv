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
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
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
    input  logic [  2:0] arsize,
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
    longint unsigned line;
    longint unsigned ready_at;
    bit [1:0]        resp;
    bit [511:0]      data;
    bit [63:0]       strb;
    int              beats;
  } far_pend_t;

  far_pend_t rd_pend[$];
  far_pend_t aw_pend[$];
  far_pend_t wr_pend[$];
  far_pend_t r_cur;
  far_pend_t b_cur;
  bit r_busy;
  int r_beat;
  bit rd_id_busy[256];
  bit wr_id_busy[256];
  int unsigned rd_inflight[longint unsigned];
  int unsigned wr_inflight[longint unsigned];
  bit [511:0] w_line;
  bit [63:0] w_strb;
  int w_beat;
  far_pend_t w_done[$];

  function automatic int latency();
    return (far_lat_min >= far_lat_max) ? far_lat_min : $urandom_range(far_lat_max, far_lat_min);
  endfunction

  function automatic bit [1:0] far_inject(longint unsigned line, bit write, bit [7:0] id);
    foreach (far_inject_rules[i]) begin
      if (line >= far_inject_rules[i].lo && line <= far_inject_rules[i].hi &&
          (far_inject_rules[i].dir == DIR_BOTH || far_inject_rules[i].dir == int'(write)) &&
          (!far_inject_rules[i].demand_only || !id[7]) &&
          far_inject_rules[i].count != 0 && $urandom_range(99) < far_inject_rules[i].pct) begin
        if (far_inject_rules[i].count > 0) far_inject_rules[i].count--;
        return RESP_SLVERR;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic bit [511:0] far_line(longint unsigned line);
    bit [511:0] data;
    data[255:0]   = far_mem.exists(2 * line) ? far_mem[2*line] : '0;
    data[511:256] = far_mem.exists(2 * line + 1) ? far_mem[2*line+1] : '0;
    return data;
  endfunction

  function automatic void count_down(ref int unsigned counts[longint unsigned],
                                     input longint unsigned line);
    if (counts.exists(line)) begin
      if (counts[line] <= 1) counts.delete(line);
      else counts[line]--;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Slave
  // --------------------------------------------------------------------------
  // Every far transaction is one line in two 32-byte beats, lower half first.
  // A read's data is taken when its first beat is offered, and a write lands
  // when its response is offered.
  always @(posedge clk) begin
    far_pend_t p;
    int pick;
    int n;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      r_busy = 1'b0;
      r_beat = 0;
      w_beat = 0;
      rd_pend.delete();
      aw_pend.delete();
      wr_pend.delete();
      w_done.delete();
      rd_inflight.delete();
      wr_inflight.delete();
      for (int i = 0; i < 256; i++) begin
        rd_id_busy[i] = 1'b0;
        wr_id_busy[i] = 1'b0;
      end
    end else begin
      // read data
      if (rvalid && rready) begin
        if (r_beat == 1) begin
          rd_id_busy[r_cur.id] = 1'b0;
          count_down(rd_inflight, r_cur.line);
          void'(ref_far_rd(int'(r_cur.id), r_cur.line, int'(r_cur.resp), cycle));
          r_busy = 1'b0;
          r_beat = 0;
        end else begin
          r_beat = 1;
        end
      end
      if (!r_busy) begin
        n = 0;
        pick = -1;
        foreach (rd_pend[i]) begin
          if (rd_pend[i].ready_at <= cycle) begin
            n++;
            if ($urandom_range(n - 1) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          r_cur = rd_pend[pick];
          r_cur.data = (r_cur.resp == RESP_OKAY) ? far_line(r_cur.line) : random_line();
          rd_pend.delete(pick);
          r_busy = 1'b1;
          r_beat = 0;
        end
      end
      if (r_busy && (!rvalid || rready)) begin
        rid    <= r_cur.id;
        rdata  <= r_beat == 0 ? r_cur.data[255:0] : r_cur.data[511:256];
        rresp  <= r_cur.resp;
        rlast  <= r_beat == 1;
        rvalid <= 1'b1;
      end else if (!r_busy) begin
        rvalid <= 1'b0;
      end

      // write response
      if (bvalid && bready) begin
        wr_id_busy[bid] = 1'b0;
        count_down(wr_inflight, b_cur.line);
        void'(ref_far_wr(int'(b_cur.id), b_cur.line, b_cur.data, b_cur.strb, int'(b_cur.resp),
                         cycle));
      end
      if (!bvalid || bready) begin
        n = 0;
        pick = -1;
        foreach (wr_pend[i]) begin
          if (wr_pend[i].ready_at <= cycle) begin
            n++;
            if ($urandom_range(n - 1) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          b_cur = wr_pend[pick];
          wr_pend.delete(pick);
          bid    <= b_cur.id;
          bresp  <= b_cur.resp;
          bvalid <= 1'b1;
          if (b_cur.resp == RESP_OKAY) begin
            for (int i = 0; i < 32; i++) begin
              if (b_cur.strb[i]) far_mem[2*b_cur.line][8*i+:8] = b_cur.data[8*i+:8];
              if (b_cur.strb[32+i]) far_mem[2*b_cur.line+1][8*i+:8] = b_cur.data[256+8*i+:8];
            end
          end
        end else begin
          bvalid <= 1'b0;
        end
      end

      // read address
      if (arvalid && arready) begin
        p.id = arid;
        p.line = longint'(araddr[39:6]);
        p.ready_at = cycle + longint'(latency()) - 1;
        p.resp = far_inject(p.line, 1'b0, arid);
        if (arlen != 8'd1 || arsize != 3'd5 || araddr[5:0] != 0)
          tb_fail($sformatf("far AR id %02x addr %010x len %0d size %0d is not a line read", arid,
                            araddr, arlen, arsize));
        if (rd_id_busy[arid]) tb_fail($sformatf("far AR id %02x reused while in flight", arid));
        if (wr_inflight.exists(p.line))
          tb_fail($sformatf("far AR line %09x while a write to it is in flight", p.line));
        rd_id_busy[arid] = 1'b1;
        if (rd_inflight.exists(p.line)) rd_inflight[p.line]++;
        else rd_inflight[p.line] = 1;
        rd_pend.push_back(p);
      end

      // write address and data
      if (awvalid && awready) begin
        p.id = awid;
        p.line = longint'(awaddr[39:6]);
        if (awlen != 8'd1 || awsize != 3'd5 || awaddr[5:0] != 0)
          tb_fail($sformatf("far AW id %02x addr %010x len %0d size %0d is not a line write", awid,
                            awaddr, awlen, awsize));
        if (wr_id_busy[awid]) tb_fail($sformatf("far AW id %02x reused while in flight", awid));
        if (wr_inflight.exists(p.line) || rd_inflight.exists(p.line))
          tb_fail($sformatf("far AW line %09x while another access to it is in flight", p.line));
        wr_id_busy[awid] = 1'b1;
        if (wr_inflight.exists(p.line)) wr_inflight[p.line]++;
        else wr_inflight[p.line] = 1;
        aw_pend.push_back(p);
      end
      if (wvalid && wready) begin
        if (w_beat == 0) begin
          w_line[255:0] = wdata;
          w_strb[31:0]  = wstrb;
          if (wlast) tb_fail("far W burst of one beat");
          w_beat = 1;
        end else begin
          w_line[511:256] = wdata;
          w_strb[63:32] = wstrb;
          if (!wlast) tb_fail("far W second beat without WLAST");
          p.data = w_line;
          p.strb = w_strb;
          w_done.push_back(p);
          w_beat = 0;
        end
      end
      while (aw_pend.size() > 0 && w_done.size() > 0) begin
        p = aw_pend.pop_front();
        p.data = w_done[0].data;
        p.strb = w_done[0].strb;
        void'(w_done.pop_front());
        p.ready_at = cycle + longint'(latency()) - 1;
        p.resp = far_inject(p.line, 1'b1, p.id);
        wr_pend.push_back(p);
      end

      awready <= $urandom_range(99) < far_ready_pct;
      wready  <= $urandom_range(99) < far_ready_pct;
      arready <= $urandom_range(99) < far_ready_pct;
    end
  end

endmodule
