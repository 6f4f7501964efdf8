// Two-port RAM wrapper, one read and one write port, one-cycle read latency
//
// Behavioural array. A read of the address written in the same cycle returns
// the old word, as the register-file macros do, so callers forward the new
// word themselves where they need it.
module kpd_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) rd_data_reg <= mem[rd_addr];
  end

  assign rd_data = rd_data_reg;

endmodule
