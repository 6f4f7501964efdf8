// Random traffic through the FIFO harness for the concurrent properties

module tb_kpd_fifo_props;

  localparam CYCLES = 20000;

  reg       clk = 1'b0;
  reg       rst_n = 1'b0;
  reg       s_valid = 1'b0;
  reg [3:0] s_data = 4'd0;
  reg       m_ready = 1'b0;
  reg       track_pick = 1'b0;
  integer   cycle;

  kpd_fifo_props #(
      .WIDTH  (4),
      .DEPTH_W(2)
  ) u_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (s_valid),
      .s_data    (s_data),
      .m_ready   (m_ready),
      .track_pick(track_pick)
  );

  always #5 clk = ~clk;

  // bursts of fill and drain, with a reset now and then
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      rst_n <= (cycle >= 3) && (($urandom % 2000) != 0);
      s_valid <= ($urandom % 4) < ((cycle / 500) % 2 ? 3 : 1);
      s_data <= $urandom;
      m_ready <= ($urandom % 4) < ((cycle / 500) % 2 ? 1 : 3);
      track_pick <= ($urandom % 3) == 0;
    end
    $display("tb_kpd_fifo_props: %0d cycles done", CYCLES);
    $finish;
  end

endmodule
