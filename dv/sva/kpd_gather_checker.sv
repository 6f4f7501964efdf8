// Handshake and framing checks for kpd_gather
module kpd_gather_checker (
    input wire         clk,
    input wire         rst_n,
    input wire         s_job_valid,
    input wire         s_job_ready,
    input wire [ 63:0] s_job_desc,
    input wire [127:0] s_job_geom,
    input wire         s_job_buf_valid,
    input wire [  1:0] s_job_buf,
    input wire [  7:0] s_job_seq,
    input wire         s_job_last,
    input wire         rd_valid,
    input wire         rd_ready,
    input wire [  1:0] rd_buf,
    input wire [  9:0] rd_row,
    input wire         rd_resp_valid,
    input wire         m_valid,
    input wire         m_ready,
    input wire [ 95:0] m_llr,
    input wire         m_first,
    input wire         m_last,
    input wire [  7:0] m_k,
    input wire [  2:0] m_al,
    input wire [  7:0] m_seq
);

  // beats of the candidate so far
  reg         first_due_reg;
  reg  [ 6:0] beats_reg;
  wire [ 6:0] beats_expected;
  wire [10:0] e_len;

  assign e_len = 11'd108 << m_al;
  assign beats_expected = (e_len + 11'd15) >> 4;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_due_reg <= 1'b1;
      beats_reg     <= 7'd0;
    end else if (m_valid && m_ready) begin
      first_due_reg <= m_last;
      beats_reg     <= m_last ? 7'd0 : beats_reg + 7'd1;
    end
  end

  job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      {s_job_desc, s_job_geom, s_job_buf_valid, s_job_buf, s_job_seq, s_job_last}
  ));

  read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      {rd_buf, rd_row}
  ));

  read_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_row < 10'd825);

  response_timing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> ##2 rd_resp_valid);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_resp_valid |-> $past(
      rd_valid && rd_ready, 2
  ));

  beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      {m_llr, m_first, m_last, m_k, m_al, m_seq}
  ));

  first_flag :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_first == first_due_reg);

  beats_per_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_last |-> beats_reg + 7'd1 == beats_expected);

  no_early_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_last |-> beats_reg + 7'd1 < beats_expected);

  no_llr_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> !(m_llr[5:0] == 6'h20 || m_llr[11:6] == 6'h20 || m_llr[17:12] == 6'h20 ||
      m_llr[23:18] == 6'h20 || m_llr[29:24] == 6'h20 || m_llr[35:30] == 6'h20 ||
      m_llr[41:36] == 6'h20 || m_llr[47:42] == 6'h20 || m_llr[53:48] == 6'h20 ||
      m_llr[59:54] == 6'h20 || m_llr[65:60] == 6'h20 || m_llr[71:66] == 6'h20 ||
      m_llr[77:72] == 6'h20 || m_llr[83:78] == 6'h20 || m_llr[89:84] == 6'h20 ||
      m_llr[95:90] == 6'h20));

endmodule

bind kpd_gather kpd_gather_checker u_gather_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_job_valid    (s_job_valid),
    .s_job_ready    (s_job_ready),
    .s_job_desc     (s_job_desc),
    .s_job_geom     (s_job_geom),
    .s_job_buf_valid(s_job_buf_valid),
    .s_job_buf      (s_job_buf),
    .s_job_seq      (s_job_seq),
    .s_job_last     (s_job_last),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_buf         (rd_buf),
    .rd_row         (rd_row),
    .rd_resp_valid  (rd_resp_valid),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .m_llr          (m_llr),
    .m_first        (m_first),
    .m_last         (m_last),
    .m_k            (m_k),
    .m_al           (m_al),
    .m_seq          (m_seq)
);
