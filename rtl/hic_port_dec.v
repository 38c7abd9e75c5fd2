// ============================================================================
// hic_port_dec.v : host burst check and line range
// ============================================================================

`include "hic_defs.vh"

module hic_port_dec (
    input  wire                           cfg_enable,
    input  wire [        `HIC_PAGE_W-1:0] cfg_host_pages,
    input  wire [        `HIC_LINE_W-1:0] line_address,
    input  wire [         `HIC_LEN_W-1:0] len,
    input  wire [                    2:0] size,
    input  wire [                    1:0] burst,
    output wire                           error,
    output wire [                    1:0] error_resp,
    output wire [                    7:0] error_code,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] wrap_mask,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] range_low,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] range_high
);

  localparam integer LineW = `HIC_LINE_IN_PAGE_W;

  wire [LineW-1:0] start_line = line_address[LineW-1:0];
  wire [LineW:0] incr_end = {1'b0, start_line} + {1'b0, len[LineW-1:0]};

  // burst checks
  wire wrap_burst = (burst == `HIC_BURST_WRAP);
  wire wrap_length_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  wire incr_fits = (len[`HIC_LEN_W-1:LineW] == 2'd0) && !incr_end[LineW];
  wire burst_ok = (burst == `HIC_BURST_INCR) ? incr_fits : (wrap_burst && wrap_length_ok);
  wire unsupported = !burst_ok || (size != `HIC_SIZE_LINE);
  wire disabled = !cfg_enable;
  wire out_of_range = (line_address[`HIC_LINE_W-1:LineW] >= cfg_host_pages);

  // answer given by the port
  assign error = disabled || unsupported || out_of_range;
  assign error_resp = (disabled || unsupported) ? `HIC_RESP_SLVERR : `HIC_RESP_DECERR;
  assign error_code = disabled ? `HIC_EC_DISABLED : unsupported ? `HIC_EC_UNSUP : `HIC_EC_DECODE;

  // lines touched
  assign wrap_mask = wrap_burst ? len[LineW-1:0] : {LineW{1'b1}};
  assign range_low = wrap_burst ? (start_line & ~len[LineW-1:0]) : start_line;
  assign range_high = wrap_burst ? (start_line | len[LineW-1:0]) : incr_end[LineW-1:0];

endmodule
