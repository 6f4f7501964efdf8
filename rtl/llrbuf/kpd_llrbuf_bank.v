// Four LLR buffers with their written bits and the row read port
//
// A row write takes its buffer's RAM port, so a read of the same buffer in
// that cycle is refused. The response is registered once after the RAM,
// which puts it two cycles after the accepted request.
`include "kpd_defs.vh"

module kpd_llrbuf_bank (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       wr_valid,
    input  wire [     `KPD_BUF_W-1:0] wr_buf,
    input  wire [`KPD_ROW_ADDR_W-1:0] wr_row,
    input  wire [     `KPD_ROW_W-1:0] wr_data,
    input  wire                       clear_valid,
    input  wire [     `KPD_BUF_W-1:0] clear_buf,
    input  wire                       rd_valid,
    output wire                       rd_ready,
    input  wire [     `KPD_BUF_W-1:0] rd_buf,
    input  wire [`KPD_ROW_ADDR_W-1:0] rd_row,
    output wire                       rd_resp_valid,
    output wire [     `KPD_ROW_W-1:0] rd_resp_data,
    output wire                       rd_resp_written
);

  localparam ROWS = 1 << `KPD_ROW_ADDR_W;

  wire                  rd_fire;
  wire [ `KPD_BUFS-1:0] buf_written;
  wire [`KPD_ROW_W-1:0] buf_rdata        [0:`KPD_BUFS-1];

  reg                   rd_pending_reg;
  reg  [`KPD_BUF_W-1:0] rd_buf_reg;
  reg                   rd_written_reg;
  reg                   resp_valid_reg;
  reg  [`KPD_ROW_W-1:0] resp_data_reg;
  reg                   resp_written_reg;

  assign rd_ready = ~(wr_valid & (wr_buf == rd_buf));
  assign rd_fire  = rd_valid & rd_ready;

  genvar bank;
  generate
    for (bank = 0; bank < `KPD_BUFS; bank = bank + 1) begin : g_buf
      reg  [ROWS-1:0] written_reg;
      wire            this_write;
      wire            this_read;

      assign this_write = wr_valid & (wr_buf == bank);
      assign this_read = rd_fire & (rd_buf == bank);
      assign buf_written[bank] = written_reg[rd_row];

      always @(posedge clk) begin
        if (!rst_n) begin
          written_reg <= {ROWS{1'b0}};
        end else if (clear_valid & (clear_buf == bank)) begin
          written_reg <= {ROWS{1'b0}};
        end else if (this_write) begin
          written_reg[wr_row] <= 1'b1;
        end
      end

      kpd_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (`KPD_ROW_W),
          .ADDR_W(`KPD_ROW_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (this_write | this_read),
          .we   (this_write),
          .addr (this_write ? wr_row : rd_row),
          .wdata(wr_data),
          .rdata(buf_rdata[bank])
      );
    end
  endgenerate

  // response pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pending_reg <= 1'b0;
      resp_valid_reg <= 1'b0;
    end else begin
      rd_pending_reg <= rd_fire;
      resp_valid_reg <= rd_pending_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_buf_reg     <= rd_buf;
      rd_written_reg <= buf_written[rd_buf];
    end
    if (rd_pending_reg) begin
      resp_data_reg    <= buf_rdata[rd_buf_reg];
      resp_written_reg <= rd_written_reg;
    end
  end

  assign rd_resp_valid   = resp_valid_reg;
  assign rd_resp_data    = resp_data_reg;
  assign rd_resp_written = resp_written_reg;

endmodule
