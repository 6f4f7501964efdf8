// Cover points of the LDPC decoder's test plan, bound into kpd_ldpc_top
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_cover (
    input wire                               clk,
    input wire                               rst_n,
    // ports
    input wire                               s_apb_psel,
    input wire                               s_apb_penable,
    input wire                               s_apb_pwrite,
    input wire [  `KPD_LDPC_APB_ADDR_W-1:0]  s_apb_paddr,
    input wire                               s_apb_pready,
    input wire                               s_apb_pslverr,
    input wire                               s_axis_llr_tvalid,
    input wire                               s_axis_llr_tready,
    input wire                               m_axi_rvalid,
    input wire                               m_axi_rready,
    input wire [                      1:0]   m_axi_rresp,
    input wire                               m_axi_bvalid,
    input wire                               m_axi_bready,
    input wire [                      1:0]   m_axi_bresp,
    input wire                               m_axis_tb_tvalid,
    input wire                               m_axis_tb_tready,
    input wire                               m_axis_sts_tvalid,
    input wire                               m_axis_sts_tready,
    // jobs and commands
    input wire                               job_valid,
    input wire                               job_ready,
    input wire [      `KPD_LDPC_DESC_W-1:0]  job_desc,
    input wire                               rxc_valid,
    input wire                               rxc_ready,
    input wire [       `KPD_LDPC_RXC_W-1:0]  rxc_data,
    input wire                               outc_valid,
    input wire                               outc_ready,
    input wire [      `KPD_LDPC_OUTC_W-1:0]  outc_data,
    input wire                               rx_done_valid,
    input wire                               rx_done_ready,
    input wire                               rx_done_short,
    input wire                               rx_done_long,
    // cores
    input wire [                      1:0]   cb_valid,
    input wire [                      1:0]   cb_ready,
    input wire [       `KPD_LDPC_CBP_W-1:0]  cb_params,
    input wire [                      1:0]   hd_valid,
    input wire [   2*`KPD_LDPC_SEQ_W-1:0]    hd_seq,
    input wire [                      1:0]   core_decoding,
    input wire [   2*`KPD_LDPC_SEQ_W-1:0]    core_seq,
    input wire [                      1:0]   core_et_stop,
    input wire [                      1:0]   core_et_limit,
    // rx, harq and job internals
    input wire [                      1:0]   buffer_taken,
    input wire                               segment_mid_beat,
    input wire [                      7:0]   stream_wrap,
    input wire                               read_raw_wait,
    input wire                               read_room_wait,
    input wire                               writes_outstanding,
    input wire                               packet_waits
);

  wire rx_cmd = rxc_valid && rxc_ready && (rxc_data[`KPD_LDPC_RXC_KIND] == `KPD_LDPC_KIND_CB);
  wire [3:0] rx_qm = rxc_data[`KPD_LDPC_RXC_QM];
  wire [`KPD_LDPC_E_W-1:0] rx_e = rxc_data[`KPD_LDPC_RXC_E];
  wire [`KPD_LDPC_CBP_W-1:0] rx_cbp = rxc_data[`KPD_LDPC_RXC_CBP];
  wire [2:0] job_nl = job_desc[`KPD_LDPC_D_NL];
  wire job_pop = job_valid && job_ready;
  wire out_cmd = outc_valid && outc_ready;
  wire [1:0] out_kind = outc_data[`KPD_LDPC_OUTC_KIND];
  wire out_one_cb = out_cmd && out_kind == `KPD_LDPC_OUT_CB && outc_data[`KPD_LDPC_OUTC_FIRST] &&
      outc_data[`KPD_LDPC_OUTC_LAST];
  wire [1:0] handoff = cb_valid & cb_ready;
  wire [5:0] handoff_rows = cb_params[`KPD_LDPC_P_ROWS];
  wire handoff_bg2 = cb_params[`KPD_LDPC_P_BG];

  // E of the first CB of the job now at rx
  reg [`KPD_LDPC_E_W-1:0] first_e_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_e_reg <= {`KPD_LDPC_E_W{1'b0}};
    end else if (rx_cmd && rxc_data[`KPD_LDPC_RXC_FIRST]) begin
      first_e_reg <= rx_e;
    end
  end

  // a core's result appearing while the other core still decodes an older CB
  wire [3:0] lead0 = hd_seq[7:4] - core_seq[3:0];
  wire [3:0] lead1 = hd_seq[3:0] - core_seq[7:4];
  wire [1:0] hd_rise;
  reg  [1:0] hd_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) hd_valid_reg <= 2'b00;
    else hd_valid_reg <= hd_valid;
  end

  assign hd_rise = hd_valid & ~hd_valid_reg;

  // descriptor and segmentation
  ldpc_nl_1 :
  cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_nl == 3'd1);
  ldpc_nl_2 :
  cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_nl == 3'd2);
  ldpc_nl_3 :
  cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_nl == 3'd3);
  ldpc_nl_4 :
  cover property (@(posedge clk) disable iff (!rst_n) job_pop && job_nl == 3'd4);
  ldpc_qm_2 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_cmd && rx_qm == 4'd2);
  ldpc_qm_4 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_cmd && rx_qm == 4'd4);
  ldpc_qm_6 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_cmd && rx_qm == 4'd6);
  ldpc_qm_8 :
  cover property (@(posedge clk) disable iff (!rst_n) rx_cmd && rx_qm == 4'd8);
  ldpc_e_above_ncb :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_cmd && rx_e > {{(`KPD_LDPC_E_W - `KPD_LDPC_NCB_W) {1'b0}}, rx_cbp[`KPD_LDPC_P_NCBC]});
  ldpc_two_e_values :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_cmd && !rxc_data[`KPD_LDPC_RXC_FIRST] && rx_e != first_e_reg);
  ldpc_one_cb_crc16 :
  cover property (@(posedge clk) disable iff (!rst_n) out_one_cb && !outc_data[`KPD_LDPC_OUTC_CRC24A]);
  ldpc_one_cb_crc24a :
  cover property (@(posedge clk) disable iff (!rst_n) out_one_cb && outc_data[`KPD_LDPC_OUTC_CRC24A]);
  ldpc_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n) out_cmd && out_kind == `KPD_LDPC_OUT_DROP);

  // packets
  ldpc_packet_before_push :
  cover property (@(posedge clk) disable iff (!rst_n) packet_waits);
  ldpc_packet_missing :
  cover property (@(posedge clk) disable iff (!rst_n) out_cmd && out_kind == `KPD_LDPC_OUT_MISSING);
  ldpc_packet_short :
  cover property (@(posedge clk) disable iff (!rst_n) rx_done_valid && rx_done_ready && rx_done_short);
  ldpc_packet_long :
  cover property (@(posedge clk) disable iff (!rst_n) rx_done_valid && rx_done_ready && rx_done_long);
  ldpc_cb_mid_beat :
  cover property (@(posedge clk) disable iff (!rst_n) segment_mid_beat);
  ldpc_stream_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |stream_wrap);
  ldpc_buffers_full_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      &buffer_taken && s_axis_llr_tvalid && !s_axis_llr_tready);

  // decoding
  ldpc_rows_4 :
  cover property (@(posedge clk) disable iff (!rst_n) |handoff && handoff_rows == 6'd4);
  ldpc_rows_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      |handoff && handoff_rows == (handoff_bg2 ? 6'd`KPD_LDPC_ROWS_BG2 : 6'd`KPD_LDPC_ROWS_BG1));
  ldpc_et_early :
  cover property (@(posedge clk) disable iff (!rst_n) |core_et_stop);
  ldpc_max_iter_reached :
  cover property (@(posedge clk) disable iff (!rst_n) |core_et_limit);
  ldpc_core_holds_result :
  cover property (@(posedge clk) disable iff (!rst_n) |(hd_valid & core_decoding));
  ldpc_cores_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      (hd_rise[1] && core_decoding[0] && !hd_valid[0] && lead0 != 4'd0 && !lead0[3]) ||
      (hd_rise[0] && core_decoding[1] && !hd_valid[1] && lead1 != 4'd0 && !lead1[3]));

  // memory
  ldpc_read_raw_wait :
  cover property (@(posedge clk) disable iff (!rst_n) read_raw_wait);
  ldpc_read_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) read_room_wait);
  ldpc_status_writes_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && m_axis_sts_tready && writes_outstanding);
  ldpc_axi_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  ldpc_axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);

  // outputs and registers
  ldpc_tb_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tb_tvalid && !m_axis_tb_tready);
  ldpc_sts_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_sts_tvalid && !m_axis_sts_tready);
  ldpc_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
      s_apb_paddr == `KPD_LDPC_R_JOB_PUSH && s_apb_pslverr);

endmodule

// The internal terms reach into the units by hierarchical name, and the
// states compared here are the units' own encodings. A packet waits for its
// push when its beat is at the front and no job, queued, being derived or
// being paired, carries its tag.
bind kpd_ldpc_top kpd_ldpc_cover u_kpd_ldpc_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .s_axis_llr_tvalid (s_axis_llr_tvalid),
    .s_axis_llr_tready (s_axis_llr_tready),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_rresp       (m_axi_rresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_bresp       (m_axi_bresp),
    .m_axis_tb_tvalid  (m_axis_tb_tvalid),
    .m_axis_tb_tready  (m_axis_tb_tready),
    .m_axis_sts_tvalid (m_axis_sts_tvalid),
    .m_axis_sts_tready (m_axis_sts_tready),
    .job_valid         (job_valid),
    .job_ready         (job_ready),
    .job_desc          (job_desc),
    .rxc_valid         (rxc_valid),
    .rxc_ready         (rxc_ready),
    .rxc_data          (rxc_data),
    .outc_valid        (outc_valid),
    .outc_ready        (outc_ready),
    .outc_data         (outc_data),
    .rx_done_valid     (rx_done_valid),
    .rx_done_ready     (rx_done_ready),
    .rx_done_short     (rx_done_short),
    .rx_done_long      (rx_done_long),
    .cb_valid          (cb_valid),
    .cb_ready          (cb_ready),
    .cb_params         (cb_params),
    .hd_valid          (hd_valid),
    .hd_seq            (hd_seq),
    .core_decoding     ({g_core[1].u_core.mode != 3'd0, g_core[0].u_core.mode != 3'd0}),
    .core_seq          ({g_core[1].u_core.p_seq, g_core[0].u_core.p_seq}),
    .core_et_stop      ({
      g_core[1].u_core.mode == 3'd2 && g_core[1].u_core.drained && !g_core[1].u_core.flag_chg &&
          !g_core[1].u_core.flag_uns && g_core[1].u_core.iter < g_core[1].u_core.p_max_iter,
      g_core[0].u_core.mode == 3'd2 && g_core[0].u_core.drained && !g_core[0].u_core.flag_chg &&
          !g_core[0].u_core.flag_uns && g_core[0].u_core.iter < g_core[0].u_core.p_max_iter
    }),
    .core_et_limit     ({
      g_core[1].u_core.mode == 3'd2 && g_core[1].u_core.drained &&
          (g_core[1].u_core.flag_chg || g_core[1].u_core.flag_uns) &&
          g_core[1].u_core.iter >= g_core[1].u_core.p_max_iter,
      g_core[0].u_core.mode == 3'd2 && g_core[0].u_core.drained &&
          (g_core[0].u_core.flag_chg || g_core[0].u_core.flag_uns) &&
          g_core[0].u_core.iter >= g_core[0].u_core.p_max_iter
    }),
    .buffer_taken      ({u_rx.buf_state_reg[1] > 3'd1, u_rx.buf_state_reg[0] > 3'd1}),
    .segment_mid_beat  (u_rx.data_seg && u_rx.first_seg_reg && u_rx.lane_reg != 5'd0),
    .stream_wrap       ({
      u_rx.g_stream[7].u_stream.wrap && u_rx.step,
      u_rx.g_stream[6].u_stream.wrap && u_rx.step,
      u_rx.g_stream[5].u_stream.wrap && u_rx.step,
      u_rx.g_stream[4].u_stream.wrap && u_rx.step,
      u_rx.g_stream[3].u_stream.wrap && u_rx.step,
      u_rx.g_stream[2].u_stream.wrap && u_rx.step,
      u_rx.g_stream[1].u_stream.wrap && u_rx.step,
      u_rx.g_stream[0].u_stream.wrap && u_rx.step
    }),
    .read_raw_wait     (u_harq.u_read.cursor_valid_reg && !u_harq.u_read.job_clear),
    .read_room_wait    (u_harq.u_read.cursor_valid_reg && u_harq.u_read.job_clear &&
                        !u_harq.u_read.buffer_room),
    .writes_outstanding(u_harq.u_write.writes_reg != 0),
    .packet_waits      (pkt_valid && !u_job.later_tag && !(u_job.state_reg != 2'd0 && u_job.own_tag))
);
