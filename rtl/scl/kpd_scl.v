// List-decoder dispatcher with its channel input buffers
//
// Candidates from rate recovery are loaded into any free input buffer, one
// more buffer than there are decoders, so the next candidate loads while the
// decoders work. A loaded buffer goes to the lowest idle decoder, and the
// decoder's number is queued so that paths leave in dispatch order, which is
// sequence-number order. A decoder frees its buffer once it has read the
// last channel LLR.
`include "kpd_defs.vh"

module kpd_scl #(
    parameter DECODERS = 1
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        s_valid,
    output wire                                        s_ready,
    input  wire [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] s_llr,
    input  wire [              `KPD_LLRS_PER_BEAT-1:0] s_frozen,
    input  wire                                        s_first,
    input  wire                                        s_last,
    input  wire [                     `KPD_NLOG_W-1:0] s_nlog,
    input  wire [                        `KPD_K_W-1:0] s_k,
    input  wire [                      `KPD_SEQ_W-1:0] s_seq,
    output wire                                        m_valid,
    input  wire                                        m_ready,
    output wire [                       `KPD_KMAX-1:0] m_bits,
    output wire [                       `KPD_PM_W-1:0] m_pm,
    output wire                                        m_last,
    output wire [                      `KPD_SEQ_W-1:0] m_seq,
    output wire [                        `KPD_K_W-1:0] m_k
);

  localparam BUFFERS = DECODERS + 1;
  localparam BUF_W = (BUFFERS > 2) ? $clog2(BUFFERS) : 1;
  localparam BUF_SLOTS = 1 << BUF_W;
  localparam DEC_W = (DECODERS > 1) ? $clog2(DECODERS) : 1;
  localparam BEATS = `KPD_NMAX / `KPD_LLRS_PER_BEAT;
  localparam BEAT_W = $clog2(BEATS);
  localparam LLR_W = `KPD_CH_LLR_W;
  localparam BEAT_LLR_W = `KPD_LLRS_PER_BEAT * LLR_W;
  localparam LANES = 2 * `KPD_LLRS_PER_BEAT;
  localparam WORD_W = LANES * LLR_W;
  localparam NLOG_W = `KPD_NLOG_W;
  localparam K_W = `KPD_K_W;
  localparam SEQ_W = `KPD_SEQ_W;
  localparam NMAX = `KPD_NMAX;
  localparam CHAN_WORDS = NMAX / LANES;
  localparam CHAN_WORD_W = $clog2(CHAN_WORDS);
  localparam KMAX = `KPD_KMAX;
  localparam PM_W = `KPD_PM_W;
  localparam ORDER_DEPTH_W = DEC_W + 1;

  // buffer states
  localparam BS_FREE = 2'd0;
  localparam BS_LOAD = 2'd1;
  localparam BS_FULL = 2'd2;
  localparam BS_BUSY = 2'd3;

  reg                             load_active_reg;
  reg  [               BUF_W-1:0] load_buf_reg;
  reg  [              BEAT_W-1:0] beat_reg;
  reg  [      BUFFERS*NLOG_W-1:0] buf_nlog_reg;
  reg  [         BUFFERS*K_W-1:0] buf_k_reg;
  reg  [       BUFFERS*SEQ_W-1:0] buf_seq_reg;
  reg  [           BUFFERS*2-1:0] buf_state_reg;
  reg  [      DECODERS*BUF_W-1:0] dec_buf_reg;

  wire                            accept;
  wire [             BUFFERS-1:0] buf_free;
  reg  [               BUF_W-1:0] first_free;
  wire [               BUF_W-1:0] load_target;
  wire [              BEAT_W-1:0] load_beat;
  wire [          BEAT_LLR_W-1:0] beat_llr;

  wire                            full_valid;
  wire                            full_pop;
  wire [               BUF_W-1:0] full_buf;
  wire                            full_ready;

  wire [            DECODERS-1:0] dec_idle;
  reg  [               DEC_W-1:0] idle_pick;
  wire                            dispatch;
  wire                            order_ready;
  wire                            order_valid;
  wire [               DEC_W-1:0] order_head;
  wire                            order_pop;

  wire [            DECODERS-1:0] dec_release;
  wire [BUF_SLOTS*NMAX*LLR_W-1:0] all_llr;
  wire [      BUF_SLOTS*NMAX-1:0] all_frozen;
  wire [    BUF_SLOTS*NLOG_W-1:0] slot_nlog;
  wire [       BUF_SLOTS*K_W-1:0] slot_k;
  wire [     BUF_SLOTS*SEQ_W-1:0] slot_seq;
  wire [     DECODERS*NLOG_W-1:0] dec_word_lo;
  wire [     DECODERS*NLOG_W-1:0] dec_word_hi;
  wire [     DECODERS*WORD_W-1:0] dec_chan_lo;
  wire [     DECODERS*WORD_W-1:0] dec_chan_hi;
  wire [       DECODERS*NMAX-1:0] dec_frozen;
  wire [            DECODERS-1:0] dec_m_valid;
  wire [            DECODERS-1:0] dec_m_ready;
  wire [       DECODERS*KMAX-1:0] dec_m_bits;
  wire [       DECODERS*PM_W-1:0] dec_m_pm;
  wire [            DECODERS-1:0] dec_m_last;
  wire [      DECODERS*SEQ_W-1:0] dec_m_seq;
  wire [        DECODERS*K_W-1:0] dec_m_k;

  // buffer allocation
  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_free
      assign buf_free[buffer] = (buf_state_reg[2*buffer+:2] == BS_FREE);
    end
  endgenerate

  integer free_index;
  always @* begin
    first_free = {BUF_W{1'b0}};
    for (free_index = BUFFERS - 1; free_index >= 0; free_index = free_index - 1) begin
      if (buf_free[free_index]) first_free = free_index[BUF_W-1:0];
    end
  end

  assign s_ready = rst_n & full_ready & (load_active_reg | (|buf_free));
  assign accept = s_valid & s_ready;
  assign load_target = load_active_reg ? load_buf_reg : first_free;
  assign load_beat = (s_first | ~load_active_reg) ? {BEAT_W{1'b0}} : beat_reg;

  // -128 is outside the decoder's LLR range
  genvar lane;
  generate
    for (lane = 0; lane < `KPD_LLRS_PER_BEAT; lane = lane + 1) begin : g_clamp
      wire [LLR_W-1:0] llr;
      assign llr = s_llr[lane*LLR_W+:LLR_W];
      assign beat_llr[lane*LLR_W+:LLR_W] = (llr == {1'b1, {(LLR_W - 1) {1'b0}}}) ?
          {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1} : llr;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      load_active_reg <= 1'b0;
      load_buf_reg <= {BUF_W{1'b0}};
      beat_reg <= {BEAT_W{1'b0}};
    end else if (accept) begin
      load_active_reg <= ~s_last;
      load_buf_reg <= load_target;
      beat_reg <= load_beat + 1'b1;
    end
  end

  // channel LLRs and frozen flags, one flop array per buffer
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buf
      reg  [NMAX*LLR_W-1:0] llr_reg;
      reg  [      NMAX-1:0] frozen_reg;
      wire                  write;
      wire [  DECODERS-1:0] dec_owner;

      assign write = accept & (load_target == buffer);
      assign all_llr[buffer*NMAX*LLR_W+:NMAX*LLR_W] = llr_reg;
      assign all_frozen[buffer*NMAX+:NMAX] = frozen_reg;

      always @(posedge clk) begin
        if (write) begin
          llr_reg[load_beat*BEAT_LLR_W+:BEAT_LLR_W] <= beat_llr;
          frozen_reg[load_beat*`KPD_LLRS_PER_BEAT+:`KPD_LLRS_PER_BEAT] <= s_frozen;
          if (load_beat == {BEAT_W{1'b0}}) begin
            buf_nlog_reg[buffer*NLOG_W+:NLOG_W] <= s_nlog;
            buf_k_reg[buffer*K_W+:K_W] <= s_k;
            buf_seq_reg[buffer*SEQ_W+:SEQ_W] <= s_seq;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          buf_state_reg[2*buffer+:2] <= BS_FREE;
        end else if (write) begin
          buf_state_reg[2*buffer+:2] <= s_last ? BS_FULL : BS_LOAD;
        end else if (dispatch & (full_buf == buffer)) begin
          buf_state_reg[2*buffer+:2] <= BS_BUSY;
        end else if (|(dec_release & dec_owner)) begin
          buf_state_reg[2*buffer+:2] <= BS_FREE;
        end
      end

      // decoders reading this buffer
      genvar owner;
      for (owner = 0; owner < DECODERS; owner = owner + 1) begin : g_owner
        assign dec_owner[owner] = (dec_buf_reg[owner*BUF_W+:BUF_W] == buffer);
      end
    end
  endgenerate

  // a buffer number past the last buffer reads zeros
  assign slot_nlog[BUFFERS*NLOG_W-1:0] = buf_nlog_reg;
  assign slot_k[BUFFERS*K_W-1:0] = buf_k_reg;
  assign slot_seq[BUFFERS*SEQ_W-1:0] = buf_seq_reg;
  generate
    if (BUF_SLOTS > BUFFERS) begin : g_pad
      assign all_llr[BUF_SLOTS*NMAX*LLR_W-1:BUFFERS*NMAX*LLR_W] = {((BUF_SLOTS - BUFFERS) * NMAX * LLR_W) {1'b0}};
      assign all_frozen[BUF_SLOTS*NMAX-1:BUFFERS*NMAX] = {((BUF_SLOTS - BUFFERS) * NMAX) {1'b0}};
      assign slot_nlog[BUF_SLOTS*NLOG_W-1:BUFFERS*NLOG_W] = {((BUF_SLOTS - BUFFERS) * NLOG_W) {1'b0}};
      assign slot_k[BUF_SLOTS*K_W-1:BUFFERS*K_W] = {((BUF_SLOTS - BUFFERS) * K_W) {1'b0}};
      assign slot_seq[BUF_SLOTS*SEQ_W-1:BUFFERS*SEQ_W] = {((BUF_SLOTS - BUFFERS) * SEQ_W) {1'b0}};
    end
  endgenerate

  // loaded buffers in arrival order
  kpd_fifo #(
      .WIDTH  (BUF_W),
      .DEPTH_W(BUF_W)
  ) u_full_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(accept & s_last),
      .s_ready(full_ready),
      .s_data (load_target),
      .m_valid(full_valid),
      .m_ready(full_pop),
      .m_data (full_buf),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed, the buffer states bound it
      .level  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // dispatch to the lowest idle decoder
  integer idle_index;
  always @* begin
    idle_pick = {DEC_W{1'b0}};
    for (idle_index = DECODERS - 1; idle_index >= 0; idle_index = idle_index - 1) begin
      if (dec_idle[idle_index]) idle_pick = idle_index[DEC_W-1:0];
    end
  end

  assign dispatch = full_valid & (|dec_idle) & order_ready;
  assign full_pop = dispatch;

  kpd_fifo #(
      .WIDTH  (DEC_W),
      .DEPTH_W(ORDER_DEPTH_W)
  ) u_order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(dispatch),
      .s_ready(order_ready),
      .s_data (idle_pick),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_head),
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed, order_ready gates dispatch
      .level  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // decoders
  genvar decoder;
  generate
    for (decoder = 0; decoder < DECODERS; decoder = decoder + 1) begin : g_dec
      wire [ BUF_W-1:0] own_buf;
      wire [NLOG_W-1:0] word_lo;
      wire [NLOG_W-1:0] word_hi;
      wire              start;

      assign own_buf = dec_buf_reg[decoder*BUF_W+:BUF_W];
      assign word_lo = dec_word_lo[decoder*NLOG_W+:NLOG_W];
      assign word_hi = dec_word_hi[decoder*NLOG_W+:NLOG_W];
      assign start   = dispatch & (idle_pick == decoder);

      always @(posedge clk) begin
        if (start) dec_buf_reg[decoder*BUF_W+:BUF_W] <= full_buf;
      end

      // channel words of the decoder's buffer
      assign dec_chan_lo[decoder*WORD_W+:WORD_W] = all_llr[{own_buf, word_lo[CHAN_WORD_W-1:0]}*WORD_W+:WORD_W];
      assign dec_chan_hi[decoder*WORD_W+:WORD_W] = all_llr[{own_buf, word_hi[CHAN_WORD_W-1:0]}*WORD_W+:WORD_W];
      assign dec_frozen[decoder*NMAX+:NMAX] = all_frozen[own_buf*NMAX+:NMAX];

      kpd_scl_dec u_dec (
          .clk         (clk),
          .rst_n       (rst_n),
          .start_valid (start),
          .start_ready (dec_idle[decoder]),
          .start_nlog  (slot_nlog[full_buf*NLOG_W+:NLOG_W]),
          .start_k     (slot_k[full_buf*K_W+:K_W]),
          .start_seq   (slot_seq[full_buf*SEQ_W+:SEQ_W]),
          .chan_word_lo(dec_word_lo[decoder*NLOG_W+:NLOG_W]),
          .chan_word_hi(dec_word_hi[decoder*NLOG_W+:NLOG_W]),
          .chan_lo     (dec_chan_lo[decoder*WORD_W+:WORD_W]),
          .chan_hi     (dec_chan_hi[decoder*WORD_W+:WORD_W]),
          .frozen      (dec_frozen[decoder*NMAX+:NMAX]),
          .buf_release (dec_release[decoder]),
          .m_valid     (dec_m_valid[decoder]),
          .m_ready     (dec_m_ready[decoder]),
          .m_bits      (dec_m_bits[decoder*KMAX+:KMAX]),
          .m_pm        (dec_m_pm[decoder*PM_W+:PM_W]),
          .m_last      (dec_m_last[decoder]),
          .m_seq       (dec_m_seq[decoder*SEQ_W+:SEQ_W]),
          .m_k         (dec_m_k[decoder*K_W+:K_W])
      );

      assign dec_m_ready[decoder] = m_ready & order_valid & (order_head == decoder);
    end
  endgenerate

  // paths in dispatch order
  generate
    if (DECODERS > 1) begin : g_order_mux
      assign m_valid = order_valid & dec_m_valid[order_head];
      assign m_bits = dec_m_bits[order_head*KMAX+:KMAX];
      assign m_pm = dec_m_pm[order_head*PM_W+:PM_W];
      assign m_last = dec_m_last[order_head];
      assign m_seq = dec_m_seq[order_head*SEQ_W+:SEQ_W];
      assign m_k = dec_m_k[order_head*K_W+:K_W];
    end else begin : g_single
      assign m_valid = order_valid & dec_m_valid[0];
      assign m_bits = dec_m_bits;
      assign m_pm = dec_m_pm;
      assign m_last = dec_m_last[0];
      assign m_seq = dec_m_seq;
      assign m_k = dec_m_k;
    end
  endgenerate

  assign order_pop = m_valid & m_ready & m_last;

endmodule
