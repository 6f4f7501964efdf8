// Reset wrapper around a miter built by yosys from two copies of one unit
//
// Only the clock and reset are tied here. The other miter inputs are left
// open and become free inputs, the same for both copies. Outputs are
// compared from the first cycle after the common reset.
module miter_reset (
    input wire clk,
    input wire rst_n
);

  reg  started = 1'b0;
  wire trigger;

  always @(posedge clk) started <= 1'b1;

  miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_n),
      .trigger (trigger)
  );

  always @(*) begin
    if (!started) assume (!rst_n);
    else assert (!trigger);
  end

endmodule
