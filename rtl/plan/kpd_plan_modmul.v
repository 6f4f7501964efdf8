// Multiplier of the hash's modular products, three register stages
//
// The 17 x 17 product is formed as four partial products of 17 x 4 or 5 bits,
// which are summed in two levels. The caller holds both operands for the
// three cycles, so nothing here needs a valid or a reset.
`include "kpd_defs.vh"

module kpd_plan_modmul (
    input  wire        clk,
    input  wire [16:0] x,
    input  wire [16:0] y,
    output wire [33:0] product
);

  // partial products
  reg [21:0] part0_reg;
  reg [20:0] part1_reg;
  reg [20:0] part2_reg;
  reg [20:0] part3_reg;

  // sums of the low and high halves of y
  reg [25:0] low_reg;
  reg [24:0] high_reg;

  reg [33:0] product_reg;

  always @(posedge clk) begin
    part0_reg   <= x * y[4:0];
    part1_reg   <= x * y[8:5];
    part2_reg   <= x * y[12:9];
    part3_reg   <= x * y[16:13];
    low_reg     <= {4'd0, part0_reg} + {part1_reg, 5'd0};
    high_reg    <= {4'd0, part2_reg} + {part3_reg, 4'd0};
    product_reg <= {8'd0, low_reg} + {high_reg, 9'd0};
  end

  assign product = product_reg;

endmodule
