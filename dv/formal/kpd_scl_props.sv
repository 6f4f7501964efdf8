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

  // helper terms: buffer states against the queues, the decoders and the harness
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_OUT = 2'd3;
  wire [2:0] full_count = u_scl.u_full_fifo.count_reg;
  wire [1:0] full_rd = u_scl.u_full_fifo.rd_ptr_reg;
  wire [2:0] order_count = u_scl.u_order_fifo.count_reg;
  wire [1:0] order_rd = u_scl.u_order_fifo.rd_ptr_reg;
  wire [1:0] dec_state_0 = u_scl.g_dec[0].u_dec.state_reg;
  wire [1:0] dec_state_1 = u_scl.g_dec[1].u_dec.state_reg;
  wire [1:0] state_own_load = buf_state >> (2 * u_scl.load_buf_reg);
  wire [SEQ_W-1:0] seq_load = u_scl.buf_seq_reg >> (SEQ_W * u_scl.load_buf_reg);

  reg       buffers_ok;
  reg [1:0] full_seen;
  reg [1:0] entry;
  reg [1:0] entry_state;
  reg [SEQ_W-1:0] entry_seq;
  integer   slot;
  always @* begin
    buffers_ok = full_count <= 3'd4 && u_scl.u_full_fifo.wr_ptr_reg == full_rd + full_count[1:0] &&
        load_active == in_candidate && in_seq == dispatch_seq + full_count &&
        (!load_active || (u_scl.load_buf_reg != 2'd3 && state_own_load == BS_LOAD &&
                          seq_load[TAG_W-1:0] == in_seq));
    full_seen = 2'd0;
    for (slot = 0; slot < 3; slot = slot + 1) begin
      if (buf_state[2*slot+:2] == BS_LOAD && !(load_active && u_scl.load_buf_reg == slot))
        buffers_ok = 1'b0;
      if (buf_state[2*slot+:2] == BS_FULL) full_seen = full_seen + 1'b1;
      if ((buf_state[2*slot+:2] == BS_BUSY) !=
          ((holding_0 && dec_buf_0 == slot) || (holding_1 && dec_buf_1 == slot)))
        buffers_ok = 1'b0;
    end
    if ({1'b0, full_seen} != full_count) buffers_ok = 1'b0;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      entry = u_scl.u_full_fifo.mem[full_rd+slot[1:0]];
      entry_state = buf_state >> (2 * entry);
      entry_seq = u_scl.buf_seq_reg >> (SEQ_W * entry);
      if (slot < full_count && (entry == 2'd3 || entry_state != BS_FULL ||
                                entry_seq[TAG_W-1:0] != dispatch_seq + slot[TAG_W-1:0]))
        buffers_ok = 1'b0;
    end
    if (holding_0 != (dec_state_0 == 2'd1) || holding_1 != (dec_state_1 == 2'd1)) buffers_ok = 1'b0;
    if ((holding_0 && dec_buf_0 == 2'd3) || (holding_1 && dec_buf_1 == 2'd3)) buffers_ok = 1'b0;
  end

  // stand-in decoder registers, packed so they can be indexed
  wire [1:0] stub_m_valid = {u_scl.g_dec[1].u_dec.m_valid_reg, u_scl.g_dec[0].u_dec.m_valid_reg};
  wire [1:0] stub_m_last = {u_scl.g_dec[1].u_dec.m_last_reg, u_scl.g_dec[0].u_dec.m_last_reg};
  wire [5:0] stub_m_rank = {u_scl.g_dec[1].u_dec.m_rank_reg, u_scl.g_dec[0].u_dec.m_rank_reg};
  wire [5:0] stub_rank = {u_scl.g_dec[1].u_dec.rank_reg, u_scl.g_dec[0].u_dec.rank_reg};
  wire [3:0] stub_state = {dec_state_1, dec_state_0};
  wire [2*SEQ_W-1:0] stub_m_seq = {u_scl.g_dec[1].u_dec.m_seq_reg, u_scl.g_dec[0].u_dec.m_seq_reg};
  wire [2*SEQ_W-1:0] stub_seq = {u_scl.g_dec[1].u_dec.seq_reg, u_scl.g_dec[0].u_dec.seq_reg};

  // order queue entries against the decoders
  reg             order_ok;
  reg             later;
  reg             member;
  reg [TAG_W-1:0] entry_tag;
  reg             decoder;
  integer         order_slot;
  integer         order_other;
  always @* begin
    order_ok = order_count <= 3'd4 &&
        u_scl.u_order_fifo.wr_ptr_reg == order_rd + order_count[1:0] &&
        dispatch_seq == out_seq + order_count;
    for (order_slot = 0; order_slot < 4; order_slot = order_slot + 1) begin
      decoder = u_scl.u_order_fifo.mem[order_rd+order_slot[1:0]];
      entry_tag = out_seq + order_slot;
      later = 1'b0;
      for (order_other = order_slot + 1; order_other < 4; order_other = order_other + 1)
        if (order_other < order_count && u_scl.u_order_fifo.mem[order_rd+order_other[1:0]] == decoder) later = 1'b1;
      if (order_slot < order_count) begin
        if (later) begin
          // an earlier decode of a restarted decoder: only its last path is left
          if (order_slot != 0 || !stub_m_valid[decoder] ||
              !stub_m_last[decoder] ||
              stub_m_seq[decoder*SEQ_W+:TAG_W] != entry_tag)
            order_ok = 1'b0;
        end else if (stub_state[decoder*2+:2] != ST_IDLE) begin
          if (stub_seq[decoder*SEQ_W+:TAG_W] != entry_tag) order_ok = 1'b0;
        end else begin
          if (order_slot != 0 || !stub_m_valid[decoder] ||
              !stub_m_last[decoder] ||
              stub_m_seq[decoder*SEQ_W+:TAG_W] != entry_tag)
            order_ok = 1'b0;
        end
      end
    end
  end

  // output registers and path counts of each decoder
  reg decoders_ok;
  reg is_head;
  reg [2:0] occurrences;
  reg [1:0] dec_state;
  integer decoder_slot;
  integer decoder_index;
  always @* begin
    decoders_ok = 1'b1;
    for (decoder_index = 0; decoder_index < 2; decoder_index = decoder_index + 1) begin
      is_head = (order_count != 3'd0) && (u_scl.u_order_fifo.mem[order_rd] == decoder_index);
      occurrences = 3'd0;
      for (decoder_slot = 0; decoder_slot < 4; decoder_slot = decoder_slot + 1)
        if (decoder_slot < order_count && u_scl.u_order_fifo.mem[order_rd+decoder_slot[1:0]] == decoder_index)
          occurrences = occurrences + 3'd1;
      dec_state = stub_state[decoder_index*2+:2];
      // a restarted decoder whose last path of the previous decode still waits
      // is queued twice
      if (occurrences != {2'd0, dec_state != ST_IDLE || stub_m_valid[decoder_index]} +
          {2'd0, dec_state != ST_IDLE && stub_m_valid[decoder_index] && stub_m_last[decoder_index]})
        decoders_ok = 1'b0;
      if (stub_m_valid[decoder_index]) begin
        if (stub_m_last[decoder_index] != (stub_m_rank[decoder_index*3+:3] == 3'd7))
          decoders_ok = 1'b0;
        if (is_head && stub_m_rank[decoder_index*3+:3] != path_beat) decoders_ok = 1'b0;
        if (!is_head && stub_m_rank[decoder_index*3+:3] != 3'd0) decoders_ok = 1'b0;
        if (!is_head && stub_m_seq[decoder_index*SEQ_W+:SEQ_W] != stub_seq[decoder_index*SEQ_W+:SEQ_W])
          decoders_ok = 1'b0;
        if (dec_state == ST_OUT && !stub_m_last[decoder_index] &&
            stub_rank[decoder_index*3+:3] != stub_m_rank[decoder_index*3+:3] + 3'd1)
          decoders_ok = 1'b0;
        if (dec_state == ST_OUT && !stub_m_last[decoder_index] &&
            stub_m_seq[decoder_index*SEQ_W+:SEQ_W] != stub_seq[decoder_index*SEQ_W+:SEQ_W])
          decoders_ok = 1'b0;
        if (dec_state != ST_OUT && !stub_m_last[decoder_index]) decoders_ok = 1'b0;
        if (dec_state != ST_IDLE && stub_m_last[decoder_index] &&
            stub_rank[decoder_index*3+:3] != 3'd0)
          decoders_ok = 1'b0;
      end else begin
        if (dec_state == ST_OUT && is_head && stub_rank[decoder_index*3+:3] != path_beat)
          decoders_ok = 1'b0;
        if (dec_state == ST_OUT && !is_head && stub_rank[decoder_index*3+:3] != 3'd0)
          decoders_ok = 1'b0;
        if (dec_state != ST_OUT && dec_state != ST_IDLE && stub_rank[decoder_index*3+:3] != 3'd0)
          decoders_ok = 1'b0;
        if (is_head && dec_state != ST_OUT && path_beat != 3'd0) decoders_ok = 1'b0;
      end
    end
    if (order_count == 3'd0 && path_beat != 3'd0) decoders_ok = 1'b0;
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
  h_buffers : assert property (@(posedge clk) !rst_n || buffers_ok);
  h_order : assert property (@(posedge clk) !rst_n || order_ok);
  h_decoders : assert property (@(posedge clk) !rst_n || decoders_ok);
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
  h_buffers : assert property (@(posedge clk) disable iff (!rst_n) buffers_ok);
  h_order : assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  h_decoders : assert property (@(posedge clk) disable iff (!rst_n) decoders_ok);
`endif

endmodule
