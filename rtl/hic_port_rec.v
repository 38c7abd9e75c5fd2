// ============================================================================
// hic_port_rec.v : error records of one host channel
// ============================================================================

`include "hic_defs.vh"

module hic_port_rec #(
    parameter integer PORT  = 0,
    parameter integer WRITE = 0
) (
    input wire clk,
    input wire rst_n,

    // burst answered by the port
    input wire                   answer_valid,
    input wire [            7:0] answer_code,
    input wire [            1:0] answer_resp,
    input wire [  `HIC_ID_W-1:0] answer_id,
    input wire [`HIC_ADDR_W-1:0] answer_addr,
    input wire [ `HIC_LEN_W-1:0] answer_len,
    input wire [            2:0] answer_size,
    input wire [            1:0] answer_burst,

    // failed demand line, and its host line in the cycle after
    input wire                   failed_valid,
    input wire [  `HIC_ID_W-1:0] failed_id,
    input wire [            1:0] failed_resp,
    input wire [`HIC_LINE_W-1:0] failed_line,

    // records
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    input  wire                  err_taken,
    output wire                  line_err_valid,
    output wire [`HIC_ERR_W-1:0] line_err_rec,
    output wire                  ev_error
);

  localparam integer AnswerInfoW = `HIC_LEN_W + 3 + 2;
  localparam [0:0] PortBit = PORT[0:0];
  localparam [0:0] WriteBit = WRITE[0:0];
  localparam [7:0] LineCode = (WRITE != 0) ? `HIC_EC_DEM_WR : `HIC_EC_DEM_RD;

  reg                  err_valid_reg;
  reg [`HIC_ERR_W-1:0] err_rec_reg;
  reg                  ev_error_reg;
  reg                  line_err_valid_reg;
  reg [ `HIC_ID_W-1:0] line_err_id_reg;
  reg [           1:0] line_err_resp_reg;

  // ----------------------------------------------------------------------------
  // Port-answered record
  // ----------------------------------------------------------------------------
  reg [ `HIC_ERR_INFO] answer_info;
  reg [`HIC_ERR_W-1:0] answer_rec;

  always @* begin
    answer_info                  = 0;
    answer_info[AnswerInfoW-1:0] = {answer_burst, answer_size, answer_len};

    answer_rec                   = {`HIC_ERR_W{1'b0}};
    answer_rec[`HIC_ERR_CODE]    = answer_code;
    answer_rec[`HIC_ERR_ID]      = answer_id;
    answer_rec[`HIC_ERR_PORT]    = PortBit;
    answer_rec[`HIC_ERR_WRITE]   = WriteBit;
    answer_rec[`HIC_ERR_RESP]    = answer_resp;
    answer_rec[`HIC_ERR_ADDR]    = answer_addr;
    answer_rec[`HIC_ERR_INFO]    = answer_info;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      ev_error_reg  <= 1'b0;
    end else begin
      if (answer_valid) begin
        err_valid_reg <= 1'b1;
      end else if (err_taken) begin
        err_valid_reg <= 1'b0;
      end
      ev_error_reg <= answer_valid;
    end
  end

  always @(posedge clk) begin
    if (answer_valid) begin
      err_rec_reg <= answer_rec;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_rec   = err_rec_reg;
  assign ev_error  = ev_error_reg;

  // ----------------------------------------------------------------------------
  // Demand line record
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      line_err_valid_reg <= 1'b0;
    end else begin
      line_err_valid_reg <= failed_valid;
    end
  end

  always @(posedge clk) begin
    if (failed_valid) begin
      line_err_id_reg   <= failed_id;
      line_err_resp_reg <= failed_resp;
    end
  end

  reg [ `HIC_ERR_INFO] line_info;
  reg [`HIC_ERR_W-1:0] line_rec;

  // Info bit 2 marks the far port. Far lines carry no record here, because
  // hic_far writes its own.
  always @* begin
    line_info                = 0;
    line_info[1:0]           = line_err_resp_reg;

    line_rec                 = {`HIC_ERR_W{1'b0}};
    line_rec[`HIC_ERR_CODE]  = LineCode;
    line_rec[`HIC_ERR_ID]    = line_err_id_reg;
    line_rec[`HIC_ERR_PORT]  = PortBit;
    line_rec[`HIC_ERR_WRITE] = WriteBit;
    line_rec[`HIC_ERR_RESP]  = `HIC_RESP_SLVERR;
    line_rec[`HIC_ERR_ADDR]  = {failed_line, {(`HIC_ADDR_W - `HIC_LINE_W) {1'b0}}};
    line_rec[`HIC_ERR_INFO]  = line_info;
  end

  assign line_err_valid = line_err_valid_reg;
  assign line_err_rec   = line_rec;

endmodule
