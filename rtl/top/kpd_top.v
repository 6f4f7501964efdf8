// Kenton-PDCCH blind-decoding engine, top level
//
// The configuration block plans every slot tick through kpd_plan, which
// publishes LLR windows to kpd_llrbuf and decode lists to kpd_sched. The
// scheduler feeds gather, rate recovery, the list decoders and the CRC
// check in candidate order, and kpd_crc posts each DCI found.
`include "kpd_defs.vh"

module kpd_top (
    input  wire                          clk,
    input  wire                          rst_n,

    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [                  15:0] s_apb_paddr,
    input  wire [                  31:0] s_apb_pwdata,
    input  wire [                   3:0] s_apb_pstrb,
    input  wire [                   2:0] s_apb_pprot,
    output wire                          s_apb_pready,
    output wire [                  31:0] s_apb_prdata,
    output wire                          s_apb_pslverr,

    input  wire                          s_axis_llr_tvalid,
    output wire                          s_axis_llr_tready,
    input  wire [  `KPD_LLR_TDATA_W-1:0] s_axis_llr_tdata,
    input  wire [  `KPD_LLR_TUSER_W-1:0] s_axis_llr_tuser,
    input  wire                          s_axis_llr_tlast,

    input  wire [        `KPD_CELLS-1:0] slot_tick,
    input  wire [`KPD_CELLS*`KPD_FRAME_W-1:0] slot_frame,
    input  wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] slot_num,
    input  wire [  `KPD_CELLS*`KPD_BWP_W-1:0] slot_bwp,

    output wire                          m_axis_dci_tvalid,
    input  wire                          m_axis_dci_tready,
    output wire [  `KPD_DCI_TDATA_W-1:0] m_axis_dci_tdata,
    output wire                          m_axis_dci_tlast,

    output wire                          irq
);

  // resets
  wire                             cfg_dp_reset;
  wire                             dp_rst_n;

  assign dp_rst_n = rst_n & ~cfg_dp_reset;

  // configuration
  wire [           `KPD_CELLS-1:0] cfg_cell_primary;
  wire [         2*`KPD_CELLS-1:0] cfg_cell_band;
  wire [         6*`KPD_CELLS-1:0] cfg_m_max;
  wire [         8*`KPD_CELLS-1:0] cfg_c_max;
  wire [                      4:0] cfg_n_cap;
  wire [         4*`KPD_CELLS-1:0] cfg_n_cells;
  wire [           `KPD_CELLS-1:0] tick_pending;

  // plan request
  wire                             plan_req_valid;
  wire                             plan_req_ready;
  wire [           `KPD_CELLS-1:0] plan_req_cells;
  wire [`KPD_CELLS*`KPD_FRAME_W-1:0] plan_req_frame;
  wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] plan_req_slot;
  wire [  `KPD_CELLS*`KPD_BWP_W-1:0] plan_req_bwp;

  // active bank read
  wire                             act_rd_en;
  wire [      `KPD_CFG_ADDR_W-1:0] act_rd_addr;
  wire [                     31:0] act_rd_data;
  wire [           `KPD_CELLS-1:0] act_copy_cells;

  // windows, commits, releases
  wire [           `KPD_CELLS-1:0] pass1_busy;
  wire [           `KPD_CELLS-1:0] plan_busy;
  wire                             win_valid;
  wire                             win_ready;
  wire [          `KPD_CELL_W-1:0] win_cell;
  wire [           `KPD_CTX_W-1:0] win_ctx;
  wire [          `KPD_SLOT_W-1:0] win_slot;
  wire [           `KPD_SYM_W-1:0] win_first_sym;
  wire [           `KPD_SYM_W-1:0] win_last_sym;
  wire                             commit_valid;
  wire                             commit_ready;
  wire [          `KPD_CELL_W-1:0] commit_cell;
  wire [           `KPD_CTX_W-1:0] commit_ctx;
  wire [                      6:0] commit_c_count;
  wire [                      6:0] commit_s_count;
  wire                             desc_wr_en;
  wire [      `KPD_DESC_ADDR_W-1:0] desc_wr_addr;
  wire [          `KPD_DESC_W-1:0] desc_wr_data;
  wire                             snap_wr_en;
  wire [      `KPD_SNAP_ADDR_W-1:0] snap_wr_addr;
  wire [                     31:0] snap_wr_data;
  wire                             ctx_release_valid;
  wire [        `KPD_CTX_ID_W-1:0] ctx_release_id;

  // window progress and cancel
  wire                             prog_valid;
  wire [          `KPD_CELL_W-1:0] prog_cell;
  wire [           `KPD_CTX_W-1:0] prog_ctx;
  wire                             prog_bound;
  wire [           `KPD_BUF_W-1:0] prog_buf;
  wire [           `KPD_SYM_W-1:0] prog_sym;
  wire                             prog_closed;
  wire                             cancel_valid;
  wire [          `KPD_CELL_W-1:0] cancel_cell;
  wire [           `KPD_CTX_W-1:0] cancel_ctx;

  // gather jobs and CRC queue
  wire                             job_valid;
  wire                             job_ready;
  wire [          `KPD_DESC_W-1:0] job_desc;
  wire [          `KPD_GEOM_W-1:0] job_geom;
  wire [          `KPD_CELL_W-1:0] job_cell;
  wire [           `KPD_CTX_W-1:0] job_ctx;
  wire                             job_buf_valid;
  wire [           `KPD_BUF_W-1:0] job_buf;
  wire [           `KPD_SEQ_W-1:0] job_seq;
  wire                             job_last;
  wire                             crcq_push;
  wire                             crcq_full;
  wire                             verdict_valid;
  wire [          `KPD_CELL_W-1:0] verdict_cell;
  wire [           `KPD_CTX_W-1:0] verdict_ctx;
  wire                             sched_busy;

  // buffer reads
  wire                             rd_valid;
  wire                             rd_ready;
  wire [           `KPD_BUF_W-1:0] rd_buf;
  wire [       `KPD_ROW_ADDR_W-1:0] rd_row;
  wire                             rd_resp_valid;
  wire [           `KPD_ROW_W-1:0] rd_resp_data;
  wire                             rd_resp_written;
  wire                             rel_valid;
  wire [           `KPD_BUF_W-1:0] rel_buf;

  // gather to rate recovery
  wire                             gat_valid;
  wire                             gat_ready;
  wire [     `KPD_LLR_TDATA_W-1:0] gat_llr;
  wire                             gat_first;
  wire                             gat_last;
  wire [             `KPD_K_W-1:0] gat_k;
  wire [                      2:0] gat_al;
  wire [           `KPD_SEQ_W-1:0] gat_seq;

  // rate recovery to decoders
  wire                             rr_valid;
  wire                             rr_ready;
  wire [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] rr_llr;
  wire [    `KPD_LLRS_PER_BEAT-1:0] rr_frozen;
  wire                             rr_first;
  wire                             rr_last;
  wire [          `KPD_NLOG_W-1:0] rr_nlog;
  wire [             `KPD_K_W-1:0] rr_k;
  wire [           `KPD_SEQ_W-1:0] rr_seq;

  // decoders to CRC check
  wire                             path_valid;
  wire                             path_ready;
  wire [             `KPD_KMAX-1:0] path_bits;
  wire [            `KPD_PM_W-1:0] path_pm;
  wire                             path_last;
  wire [           `KPD_SEQ_W-1:0] path_seq;
  wire [             `KPD_K_W-1:0] path_k;

  // status
  wire [         `KPD_CAUSE_W-1:0] plan_err;
  wire [         `KPD_CAUSE_W-1:0] llrbuf_err;
  wire                             result_event;
  wire [                      4:0] result_level;
  wire                             llr_tready;
  wire                             dci_tvalid;

  assign s_axis_llr_tready = llr_tready & dp_rst_n;
  assign m_axis_dci_tvalid = dci_tvalid & rst_n;

  kpd_cfg u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_pready    (s_apb_pready),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pslverr   (s_apb_pslverr),
      .slot_tick       (slot_tick),
      .slot_frame      (slot_frame),
      .slot_num        (slot_num),
      .slot_bwp        (slot_bwp),
      .plan_req_valid  (plan_req_valid),
      .plan_req_ready  (plan_req_ready),
      .plan_req_cells  (plan_req_cells),
      .plan_req_frame  (plan_req_frame),
      .plan_req_slot   (plan_req_slot),
      .plan_req_bwp    (plan_req_bwp),
      .tick_pending    (tick_pending),
      .plan_busy       (plan_busy),
      .act_rd_en       (act_rd_en),
      .act_rd_addr     (act_rd_addr),
      .act_rd_data     (act_rd_data),
      .act_copy_cells  (act_copy_cells),
      .cfg_dp_reset    (cfg_dp_reset),
      .cfg_cell_primary(cfg_cell_primary),
      .cfg_cell_band   (cfg_cell_band),
      .cfg_m_max       (cfg_m_max),
      .cfg_c_max       (cfg_c_max),
      .cfg_n_cap       (cfg_n_cap),
      .cfg_n_cells     (cfg_n_cells),
      .err_event       (plan_err | llrbuf_err),
      .result_event    (result_event),
      .result_level    (result_level),
      .dp_busy         (sched_busy),
      .irq             (irq)
  );

  kpd_plan u_plan (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .plan_req_valid   (plan_req_valid),
      .plan_req_ready   (plan_req_ready),
      .plan_req_cells   (plan_req_cells),
      .plan_req_frame   (plan_req_frame),
      .plan_req_slot    (plan_req_slot),
      .plan_req_bwp     (plan_req_bwp),
      .act_rd_en        (act_rd_en),
      .act_rd_addr      (act_rd_addr),
      .act_rd_data      (act_rd_data),
      .act_copy_cells   (act_copy_cells),
      .cfg_cell_primary (cfg_cell_primary),
      .cfg_cell_band    (cfg_cell_band),
      .cfg_m_max        (cfg_m_max),
      .cfg_c_max        (cfg_c_max),
      .cfg_n_cap        (cfg_n_cap),
      .cfg_n_cells      (cfg_n_cells),
      .pass1_busy       (pass1_busy),
      .plan_busy        (plan_busy),
      .m_win_valid      (win_valid),
      .m_win_ready      (win_ready),
      .m_win_cell       (win_cell),
      .m_win_ctx        (win_ctx),
      .m_win_slot       (win_slot),
      .m_win_first_sym  (win_first_sym),
      .m_win_last_sym   (win_last_sym),
      .m_commit_valid   (commit_valid),
      .m_commit_ready   (commit_ready),
      .m_commit_cell    (commit_cell),
      .m_commit_ctx     (commit_ctx),
      .m_commit_c_count (commit_c_count),
      .m_commit_s_count (commit_s_count),
      .desc_wr_en       (desc_wr_en),
      .desc_wr_addr     (desc_wr_addr),
      .desc_wr_data     (desc_wr_data),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .ctx_release_valid(ctx_release_valid),
      .ctx_release_id   (ctx_release_id),
      .err_event        (plan_err)
  );

  kpd_llrbuf u_llrbuf (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .s_win_valid      (win_valid),
      .s_win_ready      (win_ready),
      .s_win_cell       (win_cell),
      .s_win_ctx        (win_ctx),
      .s_win_slot       (win_slot),
      .s_win_first_sym  (win_first_sym),
      .s_win_last_sym   (win_last_sym),
      .cancel_valid     (cancel_valid),
      .cancel_cell      (cancel_cell),
      .cancel_ctx       (cancel_ctx),
      .hold_cells       (tick_pending | pass1_busy),
      .prog_valid       (prog_valid),
      .prog_cell        (prog_cell),
      .prog_ctx         (prog_ctx),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_buf           (rd_buf),
      .rd_row           (rd_row),
      .rd_resp_valid    (rd_resp_valid),
      .rd_resp_data     (rd_resp_data),
      .rd_resp_written  (rd_resp_written),
      .rel_valid        (rel_valid),
      .rel_buf          (rel_buf),
      .err_event        (llrbuf_err)
  );

  kpd_sched u_sched (
      .clk              (clk),
      .rst_n            (dp_rst_n),
      .desc_wr_en       (desc_wr_en),
      .desc_wr_addr     (desc_wr_addr),
      .desc_wr_data     (desc_wr_data),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_commit_valid   (commit_valid),
      .s_commit_ready   (commit_ready),
      .s_commit_cell    (commit_cell),
      .s_commit_ctx     (commit_ctx),
      .s_commit_c_count (commit_c_count),
      .s_commit_s_count (commit_s_count),
      .prog_valid       (prog_valid),
      .prog_cell        (prog_cell),
      .prog_ctx         (prog_ctx),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .cancel_valid     (cancel_valid),
      .cancel_cell      (cancel_cell),
      .cancel_ctx       (cancel_ctx),
      .m_job_valid      (job_valid),
      .m_job_ready      (job_ready),
      .m_job_desc       (job_desc),
      .m_job_geom       (job_geom),
      .m_job_cell       (job_cell),
      .m_job_ctx        (job_ctx),
      .m_job_buf_valid  (job_buf_valid),
      .m_job_buf        (job_buf),
      .m_job_seq        (job_seq),
      .m_job_last       (job_last),
      .crcq_full        (crcq_full),
      .verdict_valid    (verdict_valid),
      .verdict_cell     (verdict_cell),
      .verdict_ctx      (verdict_ctx),
      .ctx_release_valid(ctx_release_valid),
      .ctx_release_id   (ctx_release_id),
      .busy             (sched_busy)
  );

  assign crcq_push = job_valid & job_ready;

  kpd_gather u_gather (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .s_job_valid    (job_valid),
      .s_job_ready    (job_ready),
      .s_job_desc     (job_desc),
      .s_job_geom     (job_geom),
      .s_job_buf_valid(job_buf_valid),
      .s_job_buf      (job_buf),
      .s_job_seq      (job_seq),
      .s_job_last     (job_last),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_buf         (rd_buf),
      .rd_row         (rd_row),
      .rd_resp_valid  (rd_resp_valid),
      .rd_resp_data   (rd_resp_data),
      .rd_resp_written(rd_resp_written),
      .rel_valid      (rel_valid),
      .rel_buf        (rel_buf),
      .m_valid        (gat_valid),
      .m_ready        (gat_ready),
      .m_llr          (gat_llr),
      .m_first        (gat_first),
      .m_last         (gat_last),
      .m_k            (gat_k),
      .m_al           (gat_al),
      .m_seq          (gat_seq)
  );

  kpd_rr u_rr (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .s_valid (gat_valid),
      .s_ready (gat_ready),
      .s_llr   (gat_llr),
      .s_first (gat_first),
      .s_last  (gat_last),
      .s_k     (gat_k),
      .s_al    (gat_al),
      .s_seq   (gat_seq),
      .m_valid (rr_valid),
      .m_ready (rr_ready),
      .m_llr   (rr_llr),
      .m_frozen(rr_frozen),
      .m_first (rr_first),
      .m_last  (rr_last),
      .m_nlog  (rr_nlog),
      .m_k     (rr_k),
      .m_seq   (rr_seq)
  );

  kpd_scl #(
      .DECODERS(2)
  ) u_scl (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .s_valid (rr_valid),
      .s_ready (rr_ready),
      .s_llr   (rr_llr),
      .s_frozen(rr_frozen),
      .s_first (rr_first),
      .s_last  (rr_last),
      .s_nlog  (rr_nlog),
      .s_k     (rr_k),
      .s_seq   (rr_seq),
      .m_valid (path_valid),
      .m_ready (path_ready),
      .m_bits  (path_bits),
      .m_pm    (path_pm),
      .m_last  (path_last),
      .m_seq   (path_seq),
      .m_k     (path_k)
  );

  kpd_crc u_crc (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_rst_n         (dp_rst_n),
      .crcq_push        (crcq_push),
      .crcq_desc        (job_desc),
      .crcq_cell        (job_cell),
      .crcq_ctx         (job_ctx),
      .crcq_seq         (job_seq),
      .crcq_full        (crcq_full),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_valid          (path_valid),
      .s_ready          (path_ready),
      .s_bits           (path_bits),
      .s_pm             (path_pm),
      .s_last           (path_last),
      .s_seq            (path_seq),
      .s_k              (path_k),
      .verdict_valid    (verdict_valid),
      .verdict_cell     (verdict_cell),
      .verdict_ctx      (verdict_ctx),
      .m_axis_dci_tvalid(dci_tvalid),
      .m_axis_dci_tready(m_axis_dci_tready),
      .m_axis_dci_tdata (m_axis_dci_tdata),
      .m_axis_dci_tlast (m_axis_dci_tlast),
      .result_event     (result_event),
      .result_level     (result_level)
  );

endmodule
