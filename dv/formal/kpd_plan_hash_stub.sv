// USS hash of free latency and value, standing in for kpd_plan_hash in the proof
//
// Only the first CCE of a candidate depends on the seed, and the limit proof
// holds for any CCE, so the latency and the seed are free. The stand-in is
// busy from its start to its done pulse and makes no reads and no divisions.
`include "kpd_defs.vh"

module kpd_plan_hash (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [`KPD_CFG_ADDR_W-1:0] word_addr,
    input  wire [                7:0] exponent,
    output wire                       busy,
    output wire                       done,
    output wire [               16:0] y,
    output wire                       rd_en,
    output wire [`KPD_CFG_ADDR_W-1:0] rd_addr,
    input  wire [               31:0] rd_data,
    output wire                       div_start,
    output wire [                1:0] div_size,
    output wire [               33:0] div_dividend,
    output wire [               16:0] div_divisor,
    input  wire                       div_done,
    input  wire [               16:0] div_remainder
);

  reg  busy_reg;
  wire finish;
  wire [16:0] seed;

  always @(posedge clk) begin
    if (!rst_n) busy_reg <= 1'b0;
    else if (start) busy_reg <= 1'b1;
    else if (finish) busy_reg <= 1'b0;
  end

  assign busy = busy_reg;
  assign done = busy_reg & ~start & finish;
  assign y = seed;
  assign rd_en = 1'b0;
  assign rd_addr = {`KPD_CFG_ADDR_W{1'b0}};
  assign div_start = 1'b0;
  assign div_size = 2'd0;
  assign div_dividend = 34'd0;
  assign div_divisor = 17'd0;

endmodule
