// Cover points of the test plan, bound into every unit
`include "kpd_defs.vh"

// configuration and registers
module kpd_cover_cfg (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire        s_apb_pready,
    input wire        s_apb_pslverr,
    input wire [15:0] s_apb_paddr,
    input wire [ 3:0] plan_req_cells,
    input wire        plan_req_valid,
    input wire        plan_req_ready,
    input wire        overrun,
    input wire        cfg_dp_reset,
    input wire        irq
);

  wire access = s_apb_psel & s_apb_penable;

  cfg_apb_wait_shadow :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready && s_apb_paddr[15:12] == 4'h1);
  cfg_apb_wait_active :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready && s_apb_paddr[15:12] == 4'h2);
  cfg_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) access && s_apb_pready && s_apb_pslverr);
  cfg_tick_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun);
  cfg_grouped_ticks :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_req_valid && plan_req_ready && $countones(plan_req_cells) > 1);
  cfg_plan_req_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) plan_req_valid && !plan_req_ready);
  cfg_dp_reset_set :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_dp_reset);
  cfg_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule

bind kpd_cfg kpd_cover_cfg u_kpd_cover_cfg (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .s_apb_paddr   (s_apb_paddr),
    .plan_req_cells(plan_req_cells),
    .plan_req_valid(plan_req_valid),
    .plan_req_ready(plan_req_ready),
    .overrun       (overrun),
    .cfg_dp_reset  (cfg_dp_reset),
    .irq           (irq)
);

// planner
module kpd_cover_plan (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] err_event,
    input wire        m_win_valid,
    input wire        m_win_ready,
    input wire [ 3:0] m_win_first_sym,
    input wire [ 3:0] m_win_last_sym,
    input wire        m_commit_valid,
    input wire        m_commit_ready,
    input wire [ 6:0] m_commit_c_count,
    input wire [ 6:0] m_commit_s_count,
    input wire        ctx_release_valid
);

  wire win_take = m_win_valid & m_win_ready;
  wire commit_take = m_commit_valid & m_commit_ready;

  plan_occasion_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[1]);
  plan_occasion_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[2]);
  plan_css_over_limit :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[3]);
  plan_overbook_scell :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[4]);
  plan_size_budget :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[5]);
  plan_k_gt_e :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[6]);
  plan_cfg_geometry :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[7]);
  plan_overbook_pcell :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[11]);
  plan_window_three_symbols :
  cover property (@(posedge clk) disable iff (!rst_n)
      win_take && m_win_last_sym == m_win_first_sym + 4'd2);
  plan_window_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_win_valid && !m_win_ready);
  plan_commit_cancel :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_take && m_commit_c_count == 7'd0 && m_commit_s_count == 7'd0);
  plan_commit_both_lists :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_take && m_commit_c_count != 7'd0 && m_commit_s_count != 7'd0);
  plan_context_release :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_release_valid);

endmodule

bind kpd_plan kpd_cover_plan u_kpd_cover_plan (
    .clk              (clk),
    .rst_n            (rst_n),
    .err_event        (err_event),
    .m_win_valid      (m_win_valid),
    .m_win_ready      (m_win_ready),
    .m_win_first_sym  (m_win_first_sym),
    .m_win_last_sym   (m_win_last_sym),
    .m_commit_valid   (m_commit_valid),
    .m_commit_ready   (m_commit_ready),
    .m_commit_c_count (m_commit_c_count),
    .m_commit_s_count (m_commit_s_count),
    .ctx_release_valid(ctx_release_valid)
);

// LLR buffers
module kpd_cover_llrbuf (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] err_event,
    input wire        s_axis_llr_tvalid,
    input wire        s_axis_llr_tready,
    input wire        cancel_valid,
    input wire        prog_valid,
    input wire        prog_closed,
    input wire        rd_valid,
    input wire        rd_ready,
    input wire        rd_resp_valid,
    input wire        rd_resp_written
);

  llrbuf_input_short :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[8]);
  llrbuf_input_unplanned :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[9]);
  llrbuf_input_framing :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[10]);
  llrbuf_input_held :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tvalid && !s_axis_llr_tready);
  llrbuf_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_valid);
  llrbuf_window_closed :
  cover property (@(posedge clk) disable iff (!rst_n) prog_valid && prog_closed);
  llrbuf_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready);
  llrbuf_row_unwritten :
  cover property (@(posedge clk) disable iff (!rst_n) rd_resp_valid && !rd_resp_written);

endmodule

bind kpd_llrbuf kpd_cover_llrbuf u_kpd_cover_llrbuf (
    .clk              (clk),
    .rst_n            (rst_n),
    .err_event        (err_event),
    .s_axis_llr_tvalid(s_axis_llr_tvalid),
    .s_axis_llr_tready(s_axis_llr_tready),
    .cancel_valid     (cancel_valid),
    .prog_valid       (prog_valid),
    .prog_closed      (prog_closed),
    .rd_valid         (rd_valid),
    .rd_ready         (rd_ready),
    .rd_resp_valid    (rd_resp_valid),
    .rd_resp_written  (rd_resp_written)
);

// scheduler
module kpd_cover_sched (
    input wire       clk,
    input wire       rst_n,
    input wire       m_job_valid,
    input wire       m_job_ready,
    input wire       m_job_buf_valid,
    input wire       m_job_last,
    input wire       m_job_class,
    input wire       crcq_full,
    input wire       cancel_valid,
    input wire       ctx_release_valid
);

  wire job_take = m_job_valid & m_job_ready;

  sched_job_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_job_valid && !m_job_ready);
  sched_job_without_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && !m_job_buf_valid);
  sched_job_special_class :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && m_job_class);
  sched_last_of_context :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && m_job_last);
  sched_crc_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) crcq_full);
  sched_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_valid);
  sched_release :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_release_valid);

endmodule

bind kpd_sched kpd_cover_sched u_kpd_cover_sched (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_job_valid      (m_job_valid),
    .m_job_ready      (m_job_ready),
    .m_job_buf_valid  (m_job_buf_valid),
    .m_job_last       (m_job_last),
    .m_job_class      (m_job_desc[`KPD_D_CLASS]),
    .crcq_full        (crcq_full),
    .cancel_valid     (cancel_valid),
    .ctx_release_valid(ctx_release_valid)
);

// gather
module kpd_cover_gather (
    input wire       clk,
    input wire       rst_n,
    input wire       s_job_valid,
    input wire       s_job_ready,
    input wire [2:0] s_job_al,
    input wire       s_job_interleaved,
    input wire       s_job_scrambled,
    input wire       rd_resp_valid,
    input wire       rd_resp_written,
    input wire       rel_valid,
    input wire       m_valid,
    input wire       m_ready
);

  wire job_take = s_job_valid & s_job_ready;

  gather_al1 :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && s_job_al == 3'd0);
  gather_al2 :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && s_job_al == 3'd1);
  gather_al4 :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && s_job_al == 3'd2);
  gather_al8 :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && s_job_al == 3'd3);
  gather_al16 :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && s_job_al == 3'd4);
  gather_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && s_job_interleaved);
  gather_scrambled_rnti :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && s_job_scrambled);
  gather_row_unwritten :
  cover property (@(posedge clk) disable iff (!rst_n) rd_resp_valid && !rd_resp_written);
  gather_buffer_release :
  cover property (@(posedge clk) disable iff (!rst_n) rel_valid);
  gather_output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready);

endmodule

bind kpd_gather kpd_cover_gather u_kpd_cover_gather (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_job_valid      (s_job_valid),
    .s_job_ready      (s_job_ready),
    .s_job_al         (s_job_desc[`KPD_D_AL]),
    .s_job_interleaved(s_job_geom[`KPD_G_INTERLEAVED]),
    .s_job_scrambled  (s_job_desc[`KPD_D_SCR_RNTI]),
    .rd_resp_valid    (rd_resp_valid),
    .rd_resp_written  (rd_resp_written),
    .rel_valid        (rel_valid),
    .m_valid          (m_valid),
    .m_ready          (m_ready)
);

// rate recovery
module kpd_cover_rr (
    input wire       clk,
    input wire       rst_n,
    input wire       frozen_done,
    input wire       repeat_mode,
    input wire       puncture_mode,
    input wire       m_valid,
    input wire       m_ready,
    input wire       m_first,
    input wire [3:0] m_nlog
);

  wire first_take = m_valid & m_ready & m_first;

  rr_repetition :
  cover property (@(posedge clk) disable iff (!rst_n) frozen_done && repeat_mode);
  rr_puncturing :
  cover property (@(posedge clk) disable iff (!rst_n) frozen_done && puncture_mode);
  rr_shortening :
  cover property (@(posedge clk) disable iff (!rst_n)
      frozen_done && !repeat_mode && !puncture_mode);
  rr_n128 :
  cover property (@(posedge clk) disable iff (!rst_n) first_take && m_nlog == 4'd7);
  rr_n512 :
  cover property (@(posedge clk) disable iff (!rst_n) first_take && m_nlog == 4'd9);
  rr_output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready);

endmodule

bind kpd_rr kpd_cover_rr u_kpd_cover_rr (
    .clk          (clk),
    .rst_n        (rst_n),
    .frozen_done  (frozen_done),
    .repeat_mode  (repeat_mode),
    .puncture_mode(puncture_mode),
    .m_valid      (m_valid),
    .m_ready      (m_ready),
    .m_first      (m_first),
    .m_nlog       (m_nlog)
);

// list decoder
module kpd_cover_scl (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    input wire s_ready,
    input wire m_valid,
    input wire m_ready,
    input wire m_last
);

  scl_input_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready);
  scl_output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready);
  scl_paths_done :
  cover property (@(posedge clk) disable iff (!rst_n) m_valid && m_ready && m_last);

`ifdef KPD_COVER_SAVE
  // The C++ benches never write their coverage, so the model's final step does.
  final $c("vlSymsp->_vm_contextp__->coveragep()->write();");
`endif

endmodule

bind kpd_scl kpd_cover_scl u_kpd_cover_scl (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_last (m_last)
);

// CRC check and results
module kpd_cover_crc (
    input wire       clk,
    input wire       rst_n,
    input wire       dp_rst_n,
    input wire       crcq_full,
    input wire       verdict_valid,
    input wire       result_event,
    input wire       m_axis_dci_tvalid,
    input wire       m_axis_dci_tready,
    input wire       m_axis_dci_tlast,
    input wire [2:0] header_rnti_type
);

  reg [1:0] beat_reg;
  wire      header_take = m_axis_dci_tvalid & m_axis_dci_tready & (beat_reg == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) beat_reg <= 2'd0;
    else if (m_axis_dci_tvalid && m_axis_dci_tready) beat_reg <= beat_reg + 2'd1;
  end

  crc_result_posted :
  cover property (@(posedge clk) disable iff (!rst_n) result_event);
  crc_result_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_dci_tvalid && !m_axis_dci_tready);
  crc_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) crcq_full);
  crc_dp_reset_mid_result :
  cover property (@(posedge clk) disable iff (!rst_n)
      !dp_rst_n && m_axis_dci_tvalid && beat_reg != 2'd0);
  crc_rnti_c :
  cover property (@(posedge clk) disable iff (!rst_n) header_take && header_rnti_type == 3'd0);
  crc_rnti_si :
  cover property (@(posedge clk) disable iff (!rst_n) header_take && header_rnti_type == 3'd4);

endmodule

bind kpd_crc kpd_cover_crc u_kpd_cover_crc (
    .clk              (clk),
    .rst_n            (rst_n),
    .dp_rst_n         (dp_rst_n),
    .crcq_full        (crcq_full),
    .verdict_valid    (verdict_valid),
    .result_event     (result_event),
    .m_axis_dci_tvalid(m_axis_dci_tvalid),
    .m_axis_dci_tready(m_axis_dci_tready),
    .m_axis_dci_tlast (m_axis_dci_tlast),
    .header_rnti_type (m_axis_dci_tdata[42:40])
);
