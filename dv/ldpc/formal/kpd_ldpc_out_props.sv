// Out harness: one status per job in command order, TB byte count and TLAST
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_out_props (
    input wire                             clk,
    input wire                             rst_n,
    // command picks, taken when a new command is offered
    input wire                             cmd_offer,
    input wire [                      1:0] cmd_kind_pick,
    input wire [      `KPD_LDPC_TAG_W-1:0] cmd_tag_pick,
    input wire [                      4:0] cmd_bytes_pick,
    input wire                             cmd_two_pick,
    input wire                             cmd_crc24_pick,
    // cores and reports
    input wire [                      1:0] hd_valid,
    input wire [    2*`KPD_LDPC_SEQ_W-1:0] hd_seq,
    input wire [   2*`KPD_LDPC_ITER_W-1:0] hd_iters,
    input wire [     2*`KPD_LDPC_HD_W-1:0] hd_rd_data,
    input wire                             rx_done_valid,
    input wire                             rx_done_short,
    input wire                             rx_done_long,
    input wire                             hq_done_valid,
    input wire                             hq_done_read_error,
    input wire                             hq_done_write_error,
    // sinks
    input wire                             m_axis_tb_tready,
    input wire                             m_axis_sts_tready,
    input wire                             track_pick
);

  localparam SEQ_W = `KPD_LDPC_SEQ_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam TBS_W = `KPD_LDPC_TBS_W;
  localparam K_W = `KPD_LDPC_K_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam COUNT_W = 5;
  localparam BYTES_W = 8;

  // Command source. A decoded job is one to two CB commands with the same
  // tag, TBS and K', and K' carries TBS plus the TB CRC bits (and 24 CB CRC
  // bits with two CBs). An offer is held until out takes it. Tags take four
  // values, which keeps the tag registers of the pipeline small.
  reg                         offer_valid;
  reg  [                 1:0] offer_kind;
  reg  [           TAG_W-1:0] offer_tag;
  reg                         offer_first;
  reg                         offer_last;
  reg  [           SEQ_W-1:0] offer_seq;
  reg  [             K_W-1:0] offer_kprime;
  reg  [             C_W-1:0] offer_cbs;
  reg  [           TBS_W-1:0] offer_tbs;
  reg                         offer_crc24a;
  reg  [           SEQ_W-1:0] seq_next;
  wire                        outc_ready;
  wire                        take = offer_valid & outc_ready;
  wire                        more_cbs = offer_valid & (offer_kind == `KPD_LDPC_OUT_CB) & ~offer_last;
  wire [                 1:0] new_kind = (cmd_kind_pick == 2'd3) ? `KPD_LDPC_OUT_CB : cmd_kind_pick;
  wire [           TBS_W-1:0] new_tbs = {{(TBS_W - 8) {1'b0}}, 3'd0, cmd_bytes_pick} + 21'd3;
  wire [           TBS_W-1:0] new_bits = (new_tbs << 3) + (cmd_crc24_pick ? 21'd24 : 21'd16);
  wire [             K_W-1:0] new_kprime = cmd_two_pick ? new_bits[K_W:1] + 14'd24 : new_bits[K_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      seq_next    <= {SEQ_W{1'b0}};
    end else if (!offer_valid || take) begin
      if (take && more_cbs) begin
        offer_valid <= 1'b1;
        offer_first <= 1'b0;
        offer_last  <= 1'b1;
        offer_seq   <= seq_next;
        seq_next    <= seq_next + 1'b1;
      end else begin
        offer_valid  <= cmd_offer;
        offer_kind   <= new_kind;
        offer_tag    <= {{(TAG_W - 2) {1'b0}}, cmd_tag_pick[1:0]};
        offer_first  <= 1'b1;
        offer_last   <= ~(cmd_two_pick & (new_kind == `KPD_LDPC_OUT_CB));
        offer_seq    <= seq_next;
        offer_kprime <= new_kprime;
        offer_cbs    <= (cmd_two_pick & (new_kind == `KPD_LDPC_OUT_CB)) ? 9'd2 : 9'd1;
        offer_tbs    <= new_tbs << 3;
        offer_crc24a <= cmd_crc24_pick;
        if (cmd_offer && new_kind == `KPD_LDPC_OUT_CB) seq_next <= seq_next + 1'b1;
      end
    end
  end

  reg [`KPD_LDPC_OUTC_W-1:0] outc_data;
  always @* begin
    outc_data                            = {`KPD_LDPC_OUTC_W{1'b0}};
    outc_data[`KPD_LDPC_OUTC_KIND]       = offer_kind;
    outc_data[`KPD_LDPC_OUTC_TAG]        = offer_tag;
    outc_data[`KPD_LDPC_OUTC_FIRST]      = offer_first;
    outc_data[`KPD_LDPC_OUTC_LAST]       = offer_last;
    if (offer_kind == `KPD_LDPC_OUT_CB) begin
      outc_data[`KPD_LDPC_OUTC_SEQ]    = offer_seq;
      outc_data[`KPD_LDPC_OUTC_KPRIME] = offer_kprime;
      outc_data[`KPD_LDPC_OUTC_CBS]    = offer_cbs;
      outc_data[`KPD_LDPC_OUTC_TBS]    = offer_tbs;
      outc_data[`KPD_LDPC_OUTC_CRC24A] = offer_crc24a;
    end
  end

  wire [                      1:0] hd_rd_en;
  wire [2*`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr;
  wire [                      1:0] hd_release;
  wire                             rx_done_ready;
  wire                             hq_done_ready;
  wire                             m_axis_tb_tvalid;
  wire [ `KPD_LDPC_TB_TDATA_W-1:0] m_axis_tb_tdata;
  wire [ `KPD_LDPC_TB_TKEEP_W-1:0] m_axis_tb_tkeep;
  wire [            TAG_W-1:0] m_axis_tb_tuser;
  wire                             m_axis_tb_tlast;
  wire                             m_axis_sts_tvalid;
  wire [      `KPD_LDPC_STS_W-1:0] m_axis_sts_tdata;

  kpd_ldpc_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .outc_valid         (offer_valid),
      .outc_ready         (outc_ready),
      .outc_data          (outc_data),
      .hd_valid           (hd_valid),
      .hd_seq             (hd_seq),
      .hd_iters           (hd_iters),
      .hd_rd_en           (hd_rd_en),
      .hd_rd_addr         (hd_rd_addr),
      .hd_rd_data         (hd_rd_data),
      .hd_release         (hd_release),
      .rx_done_valid      (rx_done_valid),
      .rx_done_ready      (rx_done_ready),
      .rx_done_short      (rx_done_short),
      .rx_done_long       (rx_done_long),
      .hq_done_valid      (hq_done_valid),
      .hq_done_ready      (hq_done_ready),
      .hq_done_read_error (hq_done_read_error),
      .hq_done_write_error(hq_done_write_error),
      .m_axis_tb_tvalid   (m_axis_tb_tvalid),
      .m_axis_tb_tready   (m_axis_tb_tready),
      .m_axis_tb_tdata    (m_axis_tb_tdata),
      .m_axis_tb_tkeep    (m_axis_tb_tkeep),
      .m_axis_tb_tuser    (m_axis_tb_tuser),
      .m_axis_tb_tlast    (m_axis_tb_tlast),
      .m_axis_sts_tvalid  (m_axis_sts_tvalid),
      .m_axis_sts_tready  (m_axis_sts_tready),
      .m_axis_sts_tdata   (m_axis_sts_tdata)
  );

  // events
  wire job_in = take & (offer_kind != `KPD_LDPC_OUT_CB | offer_first);
  wire data_in = take & (offer_kind == `KPD_LDPC_OUT_CB) & offer_first;
  wire sts_out = m_axis_sts_tvalid & m_axis_sts_tready;
  wire tb_take = m_axis_tb_tvalid & m_axis_tb_tready;
  wire last_out = tb_take & m_axis_tb_tlast;
  wire [TAG_W-1:0] sts_tag = m_axis_sts_tdata[`KPD_LDPC_S_TAG];
  wire sts_decoded = m_axis_sts_tdata[`KPD_LDPC_S_DECODED];
  wire sts_drop = m_axis_sts_tdata[`KPD_LDPC_S_DESC_ERROR];
  wire sts_missing = m_axis_sts_tdata[`KPD_LDPC_S_MISSING];

  reg [4:0] keep_count;
  integer keep_index;
  always @* begin
    keep_count = 5'd0;
    for (keep_index = 0; keep_index < `KPD_LDPC_TB_TKEEP_W; keep_index = keep_index + 1)
    keep_count = keep_count + {4'd0, m_axis_tb_tkeep[keep_index]};
  end

  // jobs without a status, decoded jobs without TLAST, and TLASTs whose
  // status is not out yet
  reg [COUNT_W-1:0] jobs_open;
  reg [COUNT_W-1:0] tbs_open;
  reg [COUNT_W-1:0] lasts_unposted;
  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_open      <= '0;
      tbs_open       <= '0;
      lasts_unposted <= '0;
    end else begin
      jobs_open      <= jobs_open + job_in - sts_out;
      tbs_open       <= tbs_open + data_in - last_out;
      lasts_unposted <= lasts_unposted + last_out - (sts_out & sts_decoded);
    end
  end

  // Tracked job for the status stream: its tag and kind and the jobs ahead
  // of it. Any job can be the tracked one, so a lost, repeated or reordered
  // status fails a_sts_track.
  reg               track_sts;
  reg [  TAG_W-1:0] track_sts_tag;
  reg [        1:0] track_sts_kind;
  reg [COUNT_W-1:0] track_sts_ahead;
  wire track_sts_start = job_in & track_pick & ~track_sts;
  wire track_sts_head = track_sts & (track_sts_ahead == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      track_sts       <= 1'b0;
      track_sts_ahead <= '0;
    end else if (track_sts_start) begin
      track_sts       <= 1'b1;
      track_sts_tag   <= offer_tag;
      track_sts_kind  <= offer_kind;
      track_sts_ahead <= jobs_open - sts_out;
    end else if (track_sts & sts_out) begin
      if (track_sts_head) track_sts <= 1'b0;
      else track_sts_ahead <= track_sts_ahead - 1'b1;
    end
  end

  // Tracked decoded job for the TB stream: TBS/8 and the bytes sent so far
  reg               track_tb;
  reg [  TAG_W-1:0] track_tb_tag;
  reg [BYTES_W-1:0] track_tb_bytes;
  reg [BYTES_W-1:0] track_tb_sent;
  reg [COUNT_W-1:0] track_tb_ahead;
  wire track_tb_start = data_in & track_pick & ~track_tb;
  wire track_tb_head = track_tb & (track_tb_ahead == '0);
  wire [BYTES_W-1:0] sent_after = track_tb_sent + {3'd0, keep_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      track_tb       <= 1'b0;
      track_tb_ahead <= '0;
      track_tb_sent  <= '0;
    end else if (track_tb_start) begin
      track_tb       <= 1'b1;
      track_tb_tag   <= offer_tag;
      track_tb_bytes <= offer_tbs[BYTES_W+2:3];
      track_tb_ahead <= tbs_open - last_out;
      track_tb_sent  <= '0;
    end else if (track_tb & tb_take) begin
      if (!track_tb_head) begin
        if (m_axis_tb_tlast) track_tb_ahead <= track_tb_ahead - 1'b1;
      end else if (m_axis_tb_tlast) begin
        track_tb <= 1'b0;
      end else begin
        track_tb_sent <= sent_after;
      end
    end
  end

  // previous cycle, for the one-expression form
  reg       started = 1'b0;
  reg       prev_rst_n;
  reg [1:0] prev_hd_held;
  reg [2*SEQ_W-1:0] prev_hd_seq;
  always @(posedge clk) begin
    started      <= 1'b1;
    prev_rst_n   <= rst_n;
    prev_hd_held <= hd_valid & ~hd_release;
    prev_hd_seq  <= hd_seq;
  end

  // rules
  wire sts_counted = !m_axis_sts_tvalid || jobs_open != '0;
  wire sts_track = !(m_axis_sts_tvalid && track_sts_head) ||
      (sts_tag == track_sts_tag &&
       sts_decoded == (track_sts_kind == `KPD_LDPC_OUT_CB) &&
       sts_drop == (track_sts_kind == `KPD_LDPC_OUT_DROP) &&
       sts_missing == (track_sts_kind == `KPD_LDPC_OUT_MISSING));
  wire sts_after_data = !(m_axis_sts_tvalid && sts_decoded) || lasts_unposted != '0;
  wire tb_counted = !m_axis_tb_tvalid || tbs_open != '0;
  wire tb_bytes = !(m_axis_tb_tvalid && track_tb_head) ||
      (m_axis_tb_tuser == track_tb_tag &&
       (m_axis_tb_tlast ? (sent_after == track_tb_bytes) :
                          (sent_after < track_tb_bytes && m_axis_tb_tkeep == 16'hFFFF)));
  wire tb_keep = !(m_axis_tb_tvalid && m_axis_tb_tlast) ||
      (keep_count != 5'd0 && ((m_axis_tb_tkeep & (m_axis_tb_tkeep + 1'b1)) == 16'd0));

  // cores hold a CB until they release it
  wire hd_held_0 = !(prev_rst_n && prev_hd_held[0]) ||
      (hd_valid[0] && hd_seq[SEQ_W-1:0] == prev_hd_seq[SEQ_W-1:0]);
  wire hd_held_1 = !(prev_rst_n && prev_hd_held[1]) ||
      (hd_valid[1] && hd_seq[2*SEQ_W-1:SEQ_W] == prev_hd_seq[2*SEQ_W-1:SEQ_W]);

`ifdef FORMAL
  assume property (@(posedge clk) started || !rst_n);
  m_hd_held_0 : assume property (@(posedge clk) !rst_n || hd_held_0);
  m_hd_held_1 : assume property (@(posedge clk) !rst_n || hd_held_1);

  a_sts_counted : assert property (@(posedge clk) !rst_n || sts_counted);
  a_sts_track : assert property (@(posedge clk) !rst_n || sts_track);
  a_sts_after_data : assert property (@(posedge clk) !rst_n || sts_after_data);
  a_tb_counted : assert property (@(posedge clk) !rst_n || tb_counted);
  a_tb_bytes : assert property (@(posedge clk) !rst_n || tb_bytes);
  a_tb_keep : assert property (@(posedge clk) !rst_n || tb_keep);
`else
  m_hd_held_0 : assume property (@(posedge clk) disable iff (!rst_n)
      hd_valid[0] && !hd_release[0] |=> hd_valid[0] && $stable(hd_seq[SEQ_W-1:0]));
  m_hd_held_1 : assume property (@(posedge clk) disable iff (!rst_n)
      hd_valid[1] && !hd_release[1] |=> hd_valid[1] && $stable(hd_seq[2*SEQ_W-1:SEQ_W]));

  a_sts_counted : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid |-> jobs_open != '0);
  a_sts_track : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && track_sts_head |-> sts_tag == track_sts_tag &&
      sts_decoded == (track_sts_kind == `KPD_LDPC_OUT_CB) &&
      sts_drop == (track_sts_kind == `KPD_LDPC_OUT_DROP) &&
      sts_missing == (track_sts_kind == `KPD_LDPC_OUT_MISSING));
  a_sts_after_data : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && sts_decoded |-> lasts_unposted != '0);
  a_tb_counted : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid |-> tbs_open != '0);
  a_tb_bytes : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid && track_tb_head |-> m_axis_tb_tuser == track_tb_tag &&
      (m_axis_tb_tlast ? sent_after == track_tb_bytes :
                         sent_after < track_tb_bytes && m_axis_tb_tkeep == 16'hFFFF));
  a_tb_keep : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid && m_axis_tb_tlast |-> keep_count != 5'd0 &&
      (m_axis_tb_tkeep & (m_axis_tb_tkeep + 1'b1)) == 16'd0);
`endif

endmodule
