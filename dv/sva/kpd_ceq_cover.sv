// Cover points of the channel estimator's test plan, bound into kpd_ceq_top
`include "kpd_ceq_defs.vh"

module kpd_ceq_cover (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            s_axis_re_tvalid,
    input wire                            s_axis_re_tready,
    input wire                            m_axis_llr_tvalid,
    input wire                            m_axis_llr_tready,
    input wire                            m_axis_llr_tlast,
    input wire [`KPD_CEQ_LLR_TUSER_W-1:0] m_axis_llr_tuser,
    input wire                            grp_valid,
    input wire                            grp_marker,
    input wire                            grp_zero_valid,
    input wire [    `KPD_CEQ_PRB_W-1:0]   grp_prb,
    input wire [  `KPD_CEQ_GROUP_W-1:0]   grp_group,
    input wire                            grp_run_start,
    input wire                            grp_unit_start,
    input wire                            grp_unit_end,
    input wire                            grp_run_end,
    input wire                            grp_tlast,
    input wire [                   1:0]   grp_antennas,
    input wire [                   1:0]   grp_width,
    input wire [                   3:0]   commit_take,
    input wire [                   3:0]   run_open,
    input wire [                   3:0]   update_pending,
    input wire [                   3:0]   ev_dropped,
    input wire [                   3:0]   ev_framing,
    input wire [                   3:0]   ev_overlap,
    input wire [                   3:0]   ev_floor,
    input wire [                   2:0]   ev_saturated,
    input wire                            irq
);

  wire [3:0] out_re = m_axis_llr_tuser[`KPD_CEQ_LU_RE];
  wire [3:0] out_nre = m_axis_llr_tuser[`KPD_CEQ_LU_NRE];
  wire out_beat = m_axis_llr_tvalid & m_axis_llr_tready;
  wire run_token = grp_valid & ~grp_marker & grp_run_start;

  // a unit of one PRB: it starts on group 0 and ends on group 2 of the same PRB
  reg       unit_open_reg;
  reg [8:0] unit_prb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_open_reg <= 1'b0;
      unit_prb_reg  <= 9'd0;
    end else if (grp_valid & ~grp_marker & grp_unit_start) begin
      unit_open_reg <= 1'b1;
      unit_prb_reg  <= grp_prb;
    end else if (grp_valid & ~grp_marker & (grp_group == 2'd2)) begin
      unit_open_reg <= 1'b0;
    end
  end

  // settings
  ceq_width_1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_token && grp_width == 2'd0);
  ceq_width_3 :
  cover property (@(posedge clk) disable iff (!rst_n) run_token && grp_width == 2'd1);
  ceq_width_5 :
  cover property (@(posedge clk) disable iff (!rst_n) run_token && grp_width == 2'd2);
  ceq_width_7 :
  cover property (@(posedge clk) disable iff (!rst_n) run_token && grp_width == 2'd3);
  ceq_antennas_1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_token && grp_antennas == `KPD_CEQ_ANT_1);
  ceq_antennas_2 :
  cover property (@(posedge clk) disable iff (!rst_n) run_token && grp_antennas == `KPD_CEQ_ANT_2);
  ceq_antennas_4 :
  cover property (@(posedge clk) disable iff (!rst_n) run_token && grp_antennas == `KPD_CEQ_ANT_4);

  // units and runs
  ceq_unit_mid_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && grp_unit_start && !grp_run_start);
  ceq_unit_one_prb :
  cover property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && grp_group == 2'd2 && grp_unit_end && unit_open_reg &&
      unit_prb_reg == grp_prb);
  ceq_run_tlast_prb :
  cover property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && grp_run_end && grp_tlast);
  ceq_marker_zero_reg :
  cover property (@(posedge clk) disable iff (!rst_n) grp_valid && grp_marker && grp_zero_valid);
  ceq_marker_no_prb :
  cover property (@(posedge clk) disable iff (!rst_n) grp_valid && grp_marker && !grp_zero_valid);

  // errors and events
  ceq_dropped_run :
  cover property (@(posedge clk) disable iff (!rst_n) |ev_dropped);
  ceq_framing :
  cover property (@(posedge clk) disable iff (!rst_n) |ev_framing);
  ceq_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) |ev_overlap);
  ceq_noise_floor :
  cover property (@(posedge clk) disable iff (!rst_n) |ev_floor);
  ceq_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) ev_saturated != 3'd0);
  ceq_commit_take :
  cover property (@(posedge clk) disable iff (!rst_n) |commit_take);
  ceq_commit_take_open :
  cover property (@(posedge clk) disable iff (!rst_n) |(commit_take & run_open));
  ceq_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // flow control
  ceq_credit_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_re_tvalid && !s_axis_re_tready && ~|update_pending);
  ceq_update_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_re_tvalid && !s_axis_re_tready && |update_pending);
  ceq_output_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid && !m_axis_llr_tready);

  // output beats
  ceq_beat_two_prbs :
  cover property (@(posedge clk) disable iff (!rst_n) out_beat && out_re + out_nre > 4'd9);
  ceq_beat_short :
  cover property (@(posedge clk) disable iff (!rst_n) out_beat && out_nre < 4'd8 && !m_axis_llr_tlast);
  ceq_beat_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) out_beat && m_axis_llr_tlast);

  // reset while a run is open
  ceq_reset_mid_run :
  cover property (@(posedge clk) |run_open ##1 !rst_n);

endmodule

bind kpd_ceq_top kpd_ceq_cover u_kpd_ceq_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_re_tvalid (s_axis_re_tvalid),
    .s_axis_re_tready (s_axis_re_tready),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tready(m_axis_llr_tready),
    .m_axis_llr_tlast (m_axis_llr_tlast),
    .m_axis_llr_tuser (m_axis_llr_tuser),
    .grp_valid        (grp_valid),
    .grp_marker       (grp_marker),
    .grp_zero_valid   (grp_zero_valid),
    .grp_prb          (grp_prb),
    .grp_group        (grp_group),
    .grp_run_start    (grp_run_start),
    .grp_unit_start   (grp_unit_start),
    .grp_unit_end     (grp_unit_end),
    .grp_run_end      (grp_run_end),
    .grp_tlast        (grp_tlast),
    .grp_antennas     (grp_antennas),
    .grp_width        (grp_width),
    .commit_take      (commit_take),
    .run_open         (run_open),
    .update_pending   (update_pending),
    .ev_dropped       (ev_dropped),
    .ev_framing       (ev_framing),
    .ev_overlap       (ev_overlap),
    .ev_floor         (ev_floor),
    .ev_saturated     (ev_saturated),
    .irq              (irq)
);
