// Dispatcher harness: two decoders, buffer ownership and path order
`include "kpd_defs.vh"

module kpd_scl_props (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire                                         s_valid,
    input wire [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] s_llr,
    input wire [              `KPD_LLRS_PER_BEAT-1:0] s_frozen,
    input wire                                         s_first,
    input wire                                         s_last,
    input wire [                     `KPD_NLOG_W-1:0] s_nlog,
    input wire [                        `KPD_K_W-1:0] s_k,
    input wire [                      `KPD_SEQ_W-1:0] s_seq,
    input wire                                         m_ready
);

  localparam SEQ_W = `KPD_SEQ_W;
  // Sequence numbers are compared on their low three bits to keep the proof
  // small. At most seven candidates are in flight, so a lost, repeated or
  // reordered one still shows.
  localparam TAG_W = 3;
  localparam BS_FREE = 2'd0;
  localparam BS_LOAD = 2'd1;
  localparam BS_FULL = 2'd2;
  localparam BS_BUSY = 2'd3;

  wire                   s_ready;
  wire                   m_valid;
  wire [  `KPD_KMAX-1:0] m_bits;
  wire [  `KPD_PM_W-1:0] m_pm;
  wire                   m_last;
  wire [     SEQ_W-1:0] m_seq;
  wire [   `KPD_K_W-1:0] m_k;

  kpd_scl #(
      .DECODERS(2)
  ) u_scl (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_llr   (s_llr),
      .s_frozen(s_frozen),
      .s_first (s_first),
      .s_last  (s_last),
      .s_nlog  (s_nlog),
      .s_k     (s_k),
      .s_seq   (s_seq),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_bits  (m_bits),
      .m_pm    (m_pm),
      .m_last  (m_last),
      .m_seq   (m_seq),
      .m_k     (m_k)
  );

  // dispatcher internals
  wire [5:0] buf_state = u_scl.buf_state_reg;
  wire [1:0] dec_buf_0 = u_scl.dec_buf_reg[1:0];
  wire [1:0] dec_buf_1 = u_scl.dec_buf_reg[3:2];
  wire [1:0] dec_idle = u_scl.dec_idle;
  wire [1:0] dec_release = u_scl.dec_release;
  wire       start_0 = u_scl.g_dec[0].start;
  wire       start_1 = u_scl.g_dec[1].start;
  wire       dispatch = u_scl.dispatch;
  wire       full_valid = u_scl.full_valid;
  wire [1:0] full_buf = u_scl.full_buf;
  wire [1:0] load_target = u_scl.load_target;
  wire       load_active = u_scl.load_active_reg;
  wire       accept = s_valid & s_ready;
  wire [1:0] state_full = buf_state >> (2 * full_buf);
  wire [1:0] state_load = buf_state >> (2 * load_target);
  wire [1:0] state_own_0 = buf_state >> (2 * dec_buf_0);
  wire [1:0] state_own_1 = buf_state >> (2 * dec_buf_1);
  wire [SEQ_W-1:0] seq_full = u_scl.buf_seq_reg >> (SEQ_W * full_buf);

  // input candidates, numbered in arrival order
  reg             in_candidate;
  reg [TAG_W-1:0] in_seq;
  always @(posedge clk) begin
    if (!rst_n) begin
      in_candidate <= 1'b0;
      in_seq <= '0;
    end else if (accept) begin
      in_candidate <= ~s_last;
      if (s_last) in_seq <= in_seq + 1'b1;
    end
  end

  // dispatch count and buffers held by each decoder
  reg [TAG_W-1:0] dispatch_seq;
  reg       holding_0;
  reg       holding_1;
  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch_seq <= '0;
      holding_0 <= 1'b0;
      holding_1 <= 1'b0;
    end else begin
      if (dispatch) dispatch_seq <= dispatch_seq + 1'b1;
      if (start_0) holding_0 <= 1'b1;
      else if (dec_release[0]) holding_0 <= 1'b0;
      if (start_1) holding_1 <= 1'b1;
      else if (dec_release[1]) holding_1 <= 1'b0;
    end
  end

  // paths leaving
  reg [TAG_W-1:0] out_seq;
  reg [      2:0] path_beat;
  always @(posedge clk) begin
    if (!rst_n) begin
      out_seq <= '0;
      path_beat <= 3'd0;
    end else if (m_valid & m_ready) begin
      path_beat <= path_beat + 1'b1;
      if (m_last) out_seq <= out_seq + 1'b1;
    end
  end

  // previous cycle, for the restricted form
  reg started = 1'b0;
  reg prev_rst_n;
  reg prev_in_stall;
  reg prev_out_stall;
  reg [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W+`KPD_LLRS_PER_BEAT+2+`KPD_NLOG_W+`KPD_K_W+SEQ_W-1:0] prev_in;
  reg [`KPD_KMAX+`KPD_PM_W+1+SEQ_W+`KPD_K_W-1:0] prev_out;
  wire [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W+`KPD_LLRS_PER_BEAT+2+`KPD_NLOG_W+`KPD_K_W+SEQ_W-1:0] in_word =
      {s_llr, s_frozen, s_first, s_last, s_nlog, s_k, s_seq};
  wire [`KPD_KMAX+`KPD_PM_W+1+SEQ_W+`KPD_K_W-1:0] out_word = {m_bits, m_pm, m_last, m_seq, m_k};
  always @(posedge clk) begin
    started <= 1'b1;
    prev_rst_n <= rst_n;
    prev_in_stall <= s_valid & ~s_ready;
    prev_out_stall <= m_valid & ~m_ready;
    prev_in <= in_word;
    prev_out <= out_word;
  end

`ifdef FORMAL
  // rate recovery side: held beats, framed candidates, consecutive sequence numbers
  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk)
      !(rst_n && prev_rst_n && prev_in_stall) || (s_valid && in_word == prev_in));
  assume property (@(posedge clk) !(rst_n && s_valid) || s_first == ~in_candidate);
  assume property (@(posedge clk) !(rst_n && s_valid) || s_seq[TAG_W-1:0] == in_seq);

  a_load_owned : assert property (@(posedge clk)
      !(rst_n && accept) || state_load == (load_active ? BS_LOAD : BS_FREE));
  a_dispatch_full : assert property (@(posedge clk) !(rst_n && dispatch) || state_full == BS_FULL);
  a_dispatch_order : assert property (@(posedge clk)
      !(rst_n && dispatch) || seq_full[TAG_W-1:0] == dispatch_seq);
  a_start_idle : assert property (@(posedge clk)
      !rst_n || ((!start_0 || dec_idle[0]) && (!start_1 || dec_idle[1]) && !(start_0 && start_1)));
  a_owner_busy : assert property (@(posedge clk)
      !rst_n || ((!holding_0 || state_own_0 == BS_BUSY) && (!holding_1 || state_own_1 == BS_BUSY)));
  a_owner_exclusive : assert property (@(posedge clk)
      !(rst_n && holding_0 && holding_1) || dec_buf_0 != dec_buf_1);
  a_dispatch_prompt : assert property (@(posedge clk)
      !(rst_n && full_valid && dec_idle != 2'b00) || dispatch);
  a_path_order : assert property (@(posedge clk) !(rst_n && m_valid) || m_seq[TAG_W-1:0] == out_seq);
  a_path_eight : assert property (@(posedge clk)
      !(rst_n && m_valid && m_ready) || m_last == (path_beat == 3'd7));
  a_path_hold : assert property (@(posedge clk)
      !(rst_n && prev_rst_n && prev_out_stall) || (m_valid && out_word == prev_out));
`else
  m_input_hold : assume property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready |=> s_valid && $stable(in_word));
  m_input_first : assume property (@(posedge clk) disable iff (!rst_n)
      s_valid |-> s_first == !in_candidate);
  m_input_seq : assume property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_seq[TAG_W-1:0] == in_seq);

  a_load_owned : assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> state_load == (load_active ? BS_LOAD : BS_FREE));
  a_dispatch_full : assert property (@(posedge clk) disable iff (!rst_n)
      dispatch |-> state_full == BS_FULL);
  a_dispatch_order : assert property (@(posedge clk) disable iff (!rst_n)
      dispatch |-> seq_full[TAG_W-1:0] == dispatch_seq);
  a_start_idle : assert property (@(posedge clk) disable iff (!rst_n)
      start_0 || start_1 |-> (start_0 ? dec_idle[0] && !start_1 : dec_idle[1]));
  a_owner_busy : assert property (@(posedge clk) disable iff (!rst_n)
      holding_0 || holding_1 |->
      (!holding_0 || state_own_0 == BS_BUSY) && (!holding_1 || state_own_1 == BS_BUSY));
  a_owner_exclusive : assert property (@(posedge clk) disable iff (!rst_n)
      holding_0 && holding_1 |-> dec_buf_0 != dec_buf_1);
  a_dispatch_prompt : assert property (@(posedge clk) disable iff (!rst_n)
      full_valid && dec_idle != 2'b00 |-> dispatch);
  a_path_order : assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_seq[TAG_W-1:0] == out_seq);
  a_path_eight : assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_ready |-> m_last == (path_beat == 3'd7));
  a_path_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> m_valid && $stable(out_word));
`endif

endmodule
