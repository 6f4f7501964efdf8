// 32-bit saturating event counter with a clear that beats the event
module kpd_ldpc_cfg_count #(
    parameter ADD_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             event_valid,
    input  wire [ADD_W-1:0] amount,
    output wire [     31:0] count
);

  reg  [31:0] count_reg;
  wire [32:0] sum;

  assign sum = {1'b0, count_reg} + {{(33 - ADD_W) {1'b0}}, amount};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= 32'd0;
    end else if (event_valid) begin
      count_reg <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end
  end

  assign count = count_reg;

endmodule
