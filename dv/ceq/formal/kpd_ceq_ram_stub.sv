// Behavioural stand-in for kpd_ram_sp in the order proof, as deep as the FIFO
//
// kpd_ceq_pack asks for a RAM deeper than its FIFO and addresses only the
// low KPD_CEQ_FIFO_ADDR_W bits, so the stand-in keeps that many entries.
// The read latency is one cycle, as in the wrapper.
`include "kpd_ceq_defs.vh"

module kpd_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam LOW_W = `KPD_CEQ_FIFO_ADDR_W;

  reg  [WIDTH-1:0] mem                   [0:(1<<LOW_W)-1];
  reg  [WIDTH-1:0] rdata_reg;
  wire [LOW_W-1:0] low = addr[LOW_W-1:0];

  always @(posedge clk) begin
    if (en) begin
      if (we) mem[low] <= wdata;
      rdata_reg <= mem[low];
    end
  end

  assign rdata = rdata_reg;

endmodule
