// Handshake, framing and information-set size checks for kpd_rr
module kpd_rr_checker (
    input wire         clk,
    input wire         rst_n,
    input wire         s_valid,
    input wire         s_ready,
    input wire [ 95:0] s_llr,
    input wire         s_first,
    input wire         s_last,
    input wire [  7:0] s_k,
    input wire [  2:0] s_al,
    input wire [  7:0] s_seq,
    input wire         m_valid,
    input wire         m_ready,
    input wire [127:0] m_llr,
    input wire [ 15:0] m_frozen,
    input wire         m_first,
    input wire         m_last,
    input wire [  3:0] m_nlog,
    input wire [  7:0] m_k,
    input wire [  7:0] m_seq
);

  // input beats of the candidate so far
  reg  [ 6:0] in_beats_reg;
  reg         in_first_due_reg;
  wire [10:0] e_len;
  wire [ 6:0] in_expected;

  assign e_len       = 11'd108 << s_al;
  assign in_expected = (e_len + 11'd15) >> 4;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_beats_reg     <= 7'd0;
      in_first_due_reg <= 1'b1;
    end else if (s_valid && s_ready) begin
      in_beats_reg     <= s_last ? 7'd0 : in_beats_reg + 7'd1;
      in_first_due_reg <= s_last;
    end
  end

  // output beats and information positions so far
  reg     [5:0] out_beats_reg;
  reg     [8:0] info_reg;
  reg           out_first_due_reg;
  wire    [4:0] info_beat;
  wire    [5:0] out_expected;
  integer       lane;
  reg     [4:0] ones;

  always @* begin
    ones = 5'd0;
    for (lane = 0; lane < 16; lane = lane + 1) ones = ones + {4'd0, ~m_frozen[lane]};
  end

  assign info_beat    = ones;
  assign out_expected = 6'd1 << (m_nlog - 4'd4);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beats_reg     <= 6'd0;
      info_reg          <= 9'd0;
      out_first_due_reg <= 1'b1;
    end else if (m_valid && m_ready) begin
      out_beats_reg     <= m_last ? 6'd0 : out_beats_reg + 6'd1;
      info_reg          <= m_last ? 9'd0 : info_reg + {4'd0, info_beat};
      out_first_due_reg <= m_last;
    end
  end

  input_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      {s_llr, s_first, s_last, s_k, s_al, s_seq}
  ));

  input_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_first == in_first_due_reg);

  input_llrs_per_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_last |-> in_beats_reg + 7'd1 == in_expected);

  input_no_early_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_last |-> in_beats_reg + 7'd1 < in_expected);

  output_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      {m_llr, m_frozen, m_first, m_last, m_nlog, m_k, m_seq}
  ));

  output_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_first == out_first_due_reg);

  code_length_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> m_nlog >= 4'd5 && m_nlog <= 4'd9);

  output_beats_per_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_last |-> out_beats_reg + 6'd1 == out_expected);

  output_no_early_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_last |-> out_beats_reg + 6'd1 < out_expected);

  information_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_last |-> info_reg + {4'd0, info_beat} == {1'b0, m_k});

endmodule

bind kpd_rr kpd_rr_checker u_rr_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (s_valid),
    .s_ready (s_ready),
    .s_llr   (s_llr),
    .s_first (s_first),
    .s_last  (s_last),
    .s_k     (s_k),
    .s_al    (s_al),
    .s_seq   (s_seq),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_llr   (m_llr),
    .m_frozen(m_frozen),
    .m_first (m_first),
    .m_last  (m_last),
    .m_nlog  (m_nlog),
    .m_k     (m_k),
    .m_seq   (m_seq)
);
