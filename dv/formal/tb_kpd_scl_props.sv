// Random candidates through the dispatcher harness for the concurrent properties
`include "kpd_defs.vh"

module tb_kpd_scl_props;

  localparam CYCLES = 30000;

  reg                                         clk = 1'b0;
  reg                                         rst_n = 1'b0;
  reg                                         s_valid = 1'b0;
  reg [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] s_llr = '0;
  reg [              `KPD_LLRS_PER_BEAT-1:0] s_frozen = '0;
  reg                                         s_first = 1'b1;
  reg                                         s_last = 1'b0;
  reg [                     `KPD_NLOG_W-1:0] s_nlog = '0;
  reg [                        `KPD_K_W-1:0] s_k = '0;
  reg [                      `KPD_SEQ_W-1:0] s_seq = '0;
  reg                                         m_ready = 1'b0;
  reg [                                 5:0] beats_left = 6'd0;
  integer                                     cycle;
  integer                                     paths = 0;
  integer                                     beats;

  kpd_scl_props u_props (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_llr   (s_llr),
      .s_frozen(s_frozen),
      .s_first (s_first),
      .s_last  (s_last),
      .s_nlog  (s_nlog),
      .s_k     (s_k),
      .s_seq   (s_seq),
      .m_ready (m_ready)
  );

  always #5 clk = ~clk;

  // rate recovery side: candidates of 1 to 32 beats with consecutive sequence numbers
  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
      s_first <= 1'b1;
      s_seq <= '0;
      beats_left <= 6'd0;
    end else if (!s_valid || u_props.s_ready) begin
      if (s_valid && s_last) s_seq <= s_seq + 1'b1;
      if (s_valid && !s_last) begin
        s_first <= 1'b0;
        s_last <= (beats_left == 6'd1);
        beats_left <= beats_left - 1'b1;
        s_llr <= {4{$urandom}};
      end else if (($urandom % 3) == 0) begin
        beats = $urandom % 32;
        s_valid <= 1'b1;
        s_first <= 1'b1;
        beats_left <= beats[5:0];
        s_last <= (beats == 0);
        s_k <= $urandom;
        s_nlog <= 4'd5 + ($urandom % 5);
        s_llr <= {4{$urandom}};
      end else begin
        s_valid <= 1'b0;
        s_first <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    m_ready <= ($urandom % 4) != 0;
    if (rst_n && u_props.m_valid && m_ready) paths = paths + 1;
  end

  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      rst_n <= (cycle >= 3) && (($urandom % 5000) != 0);
    end
    $display("tb_kpd_scl_props: %0d cycles, %0d path beats", CYCLES, paths);
    $finish;
  end

endmodule
