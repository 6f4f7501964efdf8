// Top-level testbench wrapper: kpd_top with its internal channels brought out as probes
`include "kpd_defs.vh"

module tb_top (
    input  logic                                          clk,
    input  logic                                          rst_n,

    input  logic                                          s_apb_psel,
    input  logic                                          s_apb_penable,
    input  logic                                          s_apb_pwrite,
    input  logic [                                  15:0] s_apb_paddr,
    input  logic [                                  31:0] s_apb_pwdata,
    input  logic [                                   3:0] s_apb_pstrb,
    input  logic [                                   2:0] s_apb_pprot,
    output logic                                          s_apb_pready,
    output logic [                                  31:0] s_apb_prdata,
    output logic                                          s_apb_pslverr,

    input  logic                                          s_axis_llr_tvalid,
    output logic                                          s_axis_llr_tready,
    input  logic [                 `KPD_LLR_TDATA_W-1:0] s_axis_llr_tdata,
    input  logic [                 `KPD_LLR_TUSER_W-1:0] s_axis_llr_tuser,
    input  logic                                          s_axis_llr_tlast,

    input  logic [                       `KPD_CELLS-1:0] slot_tick,
    input  logic [          `KPD_CELLS*`KPD_FRAME_W-1:0] slot_frame,
    input  logic [           `KPD_CELLS*`KPD_SLOT_W-1:0] slot_num,
    input  logic [            `KPD_CELLS*`KPD_BWP_W-1:0] slot_bwp,

    output logic                                          m_axis_dci_tvalid,
    input  logic                                          m_axis_dci_tready,
    output logic [                 `KPD_DCI_TDATA_W-1:0] m_axis_dci_tdata,
    output logic                                          m_axis_dci_tlast,

    output logic                                          irq,

    // plan request
    output logic                                          probe_plan_req_valid,
    output logic                                          probe_plan_req_ready,
    output logic [                       `KPD_CELLS-1:0] probe_plan_req_cells,
    output logic [          `KPD_CELLS*`KPD_FRAME_W-1:0] probe_plan_req_frame,
    output logic [           `KPD_CELLS*`KPD_SLOT_W-1:0] probe_plan_req_slot,
    output logic [            `KPD_CELLS*`KPD_BWP_W-1:0] probe_plan_req_bwp,

    // windows, commits, snapshots, releases
    output logic                                          probe_win_valid,
    output logic                                          probe_win_ready,
    output logic [                      `KPD_CELL_W-1:0] probe_win_cell,
    output logic [                       `KPD_CTX_W-1:0] probe_win_ctx,
    output logic [                      `KPD_SLOT_W-1:0] probe_win_slot,
    output logic [                       `KPD_SYM_W-1:0] probe_win_first_sym,
    output logic [                       `KPD_SYM_W-1:0] probe_win_last_sym,
    output logic                                          probe_commit_valid,
    output logic                                          probe_commit_ready,
    output logic [                      `KPD_CELL_W-1:0] probe_commit_cell,
    output logic [                       `KPD_CTX_W-1:0] probe_commit_ctx,
    output logic [                                   6:0] probe_commit_c_count,
    output logic [                                   6:0] probe_commit_s_count,
    output logic                                          probe_snap_wr_en,
    output logic [                  `KPD_SNAP_ADDR_W-1:0] probe_snap_wr_addr,
    output logic [                                  31:0] probe_snap_wr_data,
    output logic                                          probe_ctx_release_valid,
    output logic [                    `KPD_CTX_ID_W-1:0] probe_ctx_release_id,
    output logic                                          probe_cancel_valid,
    output logic [                      `KPD_CELL_W-1:0] probe_cancel_cell,
    output logic [                       `KPD_CTX_W-1:0] probe_cancel_ctx,

    // gather jobs and verdicts
    output logic                                          probe_job_valid,
    output logic                                          probe_job_ready,
    output logic [                      `KPD_DESC_W-1:0] probe_job_desc,
    output logic [                      `KPD_CELL_W-1:0] probe_job_cell,
    output logic [                       `KPD_CTX_W-1:0] probe_job_ctx,
    output logic [                       `KPD_SEQ_W-1:0] probe_job_seq,
    output logic                                          probe_job_last,
    output logic                                          probe_verdict_valid,
    output logic [                      `KPD_CELL_W-1:0] probe_verdict_cell,
    output logic [                       `KPD_CTX_W-1:0] probe_verdict_ctx,

    // rate recovery to decoders
    output logic                                          probe_rr_valid,
    output logic                                          probe_rr_ready,
    output logic                                          probe_rr_first,
    output logic                                          probe_rr_last,
    output logic [                       `KPD_SEQ_W-1:0] probe_rr_seq,
    output logic [                      `KPD_NLOG_W-1:0] probe_rr_nlog,
    output logic [                         `KPD_K_W-1:0] probe_rr_k,

    // decoders to CRC check
    output logic                                          probe_path_valid,
    output logic                                          probe_path_ready,
    output logic [                        `KPD_KMAX-1:0] probe_path_bits,
    output logic [                        `KPD_PM_W-1:0] probe_path_pm,
    output logic                                          probe_path_last,
    output logic [                       `KPD_SEQ_W-1:0] probe_path_seq,
    output logic [                         `KPD_K_W-1:0] probe_path_k,

    // other channel handshakes, for the watchdog
    output logic                                          probe_gat_valid,
    output logic                                          probe_gat_ready,
    output logic [                 `KPD_LLR_TDATA_W-1:0] probe_gat_llr,
    output logic                                          probe_gat_first,
    output logic                                          probe_gat_last,
    output logic [                       `KPD_SEQ_W-1:0] probe_gat_seq,
    output logic [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] probe_rr_llr,
    output logic [                `KPD_LLRS_PER_BEAT-1:0] probe_rr_frozen,
    output logic                                          probe_rd_valid,
    output logic                                          probe_rd_ready,
    output logic                                          probe_dp_rst_n,
    output logic [                     `KPD_CAUSE_W-1:0] probe_err_event
);

  kpd_top u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .slot_tick        (slot_tick),
      .slot_frame       (slot_frame),
      .slot_num         (slot_num),
      .slot_bwp         (slot_bwp),
      .m_axis_dci_tvalid(m_axis_dci_tvalid),
      .m_axis_dci_tready(m_axis_dci_tready),
      .m_axis_dci_tdata (m_axis_dci_tdata),
      .m_axis_dci_tlast (m_axis_dci_tlast),
      .irq              (irq)
  );

  // probes
  assign probe_plan_req_valid    = u_top.plan_req_valid;
  assign probe_plan_req_ready    = u_top.plan_req_ready;
  assign probe_plan_req_cells    = u_top.plan_req_cells;
  assign probe_plan_req_frame    = u_top.plan_req_frame;
  assign probe_plan_req_slot     = u_top.plan_req_slot;
  assign probe_plan_req_bwp      = u_top.plan_req_bwp;

  assign probe_win_valid         = u_top.win_valid;
  assign probe_win_ready         = u_top.win_ready;
  assign probe_win_cell          = u_top.win_cell;
  assign probe_win_ctx           = u_top.win_ctx;
  assign probe_win_slot          = u_top.win_slot;
  assign probe_win_first_sym     = u_top.win_first_sym;
  assign probe_win_last_sym      = u_top.win_last_sym;
  assign probe_commit_valid      = u_top.commit_valid;
  assign probe_commit_ready      = u_top.commit_ready;
  assign probe_commit_cell       = u_top.commit_cell;
  assign probe_commit_ctx        = u_top.commit_ctx;
  assign probe_commit_c_count    = u_top.commit_c_count;
  assign probe_commit_s_count    = u_top.commit_s_count;
  assign probe_snap_wr_en        = u_top.snap_wr_en;
  assign probe_snap_wr_addr      = u_top.snap_wr_addr;
  assign probe_snap_wr_data      = u_top.snap_wr_data;
  assign probe_ctx_release_valid = u_top.ctx_release_valid;
  assign probe_ctx_release_id    = u_top.ctx_release_id;
  assign probe_cancel_valid      = u_top.cancel_valid;
  assign probe_cancel_cell       = u_top.cancel_cell;
  assign probe_cancel_ctx        = u_top.cancel_ctx;

  assign probe_job_valid         = u_top.job_valid;
  assign probe_job_ready         = u_top.job_ready;
  assign probe_job_desc          = u_top.job_desc;
  assign probe_job_cell          = u_top.job_cell;
  assign probe_job_ctx           = u_top.job_ctx;
  assign probe_job_seq           = u_top.job_seq;
  assign probe_job_last          = u_top.job_last;
  assign probe_verdict_valid     = u_top.verdict_valid;
  assign probe_verdict_cell      = u_top.verdict_cell;
  assign probe_verdict_ctx       = u_top.verdict_ctx;

  assign probe_rr_valid          = u_top.rr_valid;
  assign probe_rr_ready          = u_top.rr_ready;
  assign probe_rr_first          = u_top.rr_first;
  assign probe_rr_last           = u_top.rr_last;
  assign probe_rr_seq            = u_top.rr_seq;
  assign probe_rr_nlog           = u_top.rr_nlog;
  assign probe_rr_k              = u_top.rr_k;

  assign probe_path_valid        = u_top.path_valid;
  assign probe_path_ready        = u_top.path_ready;
  assign probe_path_bits         = u_top.path_bits;
  assign probe_path_pm           = u_top.path_pm;
  assign probe_path_last         = u_top.path_last;
  assign probe_path_seq          = u_top.path_seq;
  assign probe_path_k            = u_top.path_k;

  assign probe_gat_valid         = u_top.gat_valid;
  assign probe_gat_ready         = u_top.gat_ready;
  assign probe_gat_llr           = u_top.gat_llr;
  assign probe_gat_first         = u_top.gat_first;
  assign probe_gat_last          = u_top.gat_last;
  assign probe_gat_seq           = u_top.gat_seq;
  assign probe_rr_llr            = u_top.rr_llr;
  assign probe_rr_frozen         = u_top.rr_frozen;
  assign probe_rd_valid          = u_top.rd_valid;
  assign probe_rd_ready          = u_top.rd_ready;
  assign probe_dp_rst_n          = u_top.dp_rst_n;
  assign probe_err_event         = u_top.plan_err | u_top.llrbuf_err;

endmodule
