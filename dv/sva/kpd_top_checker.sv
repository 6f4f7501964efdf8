// Port and channel rules of kpd_top
`include "kpd_defs.vh"

module kpd_top_checker (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   dp_rst_n,

    input logic                                   s_apb_psel,
    input logic                                   s_apb_penable,
    input logic                                   s_apb_pwrite,
    input logic [                           15:0] s_apb_paddr,
    input logic [                           31:0] s_apb_pwdata,
    input logic                                   s_apb_pready,
    input logic                                   s_apb_pslverr,

    input logic                                   s_axis_llr_tvalid,
    input logic                                   s_axis_llr_tready,
    input logic [          `KPD_LLR_TDATA_W-1:0] s_axis_llr_tdata,
    input logic [          `KPD_LLR_TUSER_W-1:0] s_axis_llr_tuser,
    input logic                                   s_axis_llr_tlast,

    input logic                                   m_axis_dci_tvalid,
    input logic                                   m_axis_dci_tready,
    input logic [          `KPD_DCI_TDATA_W-1:0] m_axis_dci_tdata,
    input logic                                   m_axis_dci_tlast,

    input logic                                   plan_req_valid,
    input logic                                   plan_req_ready,
    input logic [                `KPD_CELLS-1:0] plan_req_cells,
    input logic [   `KPD_CELLS*`KPD_FRAME_W-1:0] plan_req_frame,
    input logic [    `KPD_CELLS*`KPD_SLOT_W-1:0] plan_req_slot,
    input logic [     `KPD_CELLS*`KPD_BWP_W-1:0] plan_req_bwp,

    input logic                                   win_valid,
    input logic                                   win_ready,
    input logic [               `KPD_CELL_W-1:0] win_cell,
    input logic [                `KPD_CTX_W-1:0] win_ctx,
    input logic [               `KPD_SLOT_W-1:0] win_slot,
    input logic [                `KPD_SYM_W-1:0] win_first_sym,
    input logic [                `KPD_SYM_W-1:0] win_last_sym,

    input logic                                   commit_valid,
    input logic                                   commit_ready,
    input logic [               `KPD_CELL_W-1:0] commit_cell,
    input logic [                `KPD_CTX_W-1:0] commit_ctx,
    input logic [                            6:0] commit_c_count,
    input logic [                            6:0] commit_s_count,

    input logic                                   job_valid,
    input logic                                   job_ready,
    input logic [               `KPD_DESC_W-1:0] job_desc,
    input logic [               `KPD_GEOM_W-1:0] job_geom,
    input logic [               `KPD_CELL_W-1:0] job_cell,
    input logic [                `KPD_CTX_W-1:0] job_ctx,
    input logic                                   job_buf_valid,
    input logic [                `KPD_BUF_W-1:0] job_buf,
    input logic [                `KPD_SEQ_W-1:0] job_seq,
    input logic                                   job_last,
    input logic                                   crcq_full,

    input logic                                   verdict_valid,
    input logic [               `KPD_CELL_W-1:0] verdict_cell,
    input logic [                `KPD_CTX_W-1:0] verdict_ctx,
    input logic                                   ctx_release_valid,
    input logic [             `KPD_CTX_ID_W-1:0] ctx_release_id,

    input logic                                   rd_valid,
    input logic                                   rd_ready,
    input logic [                `KPD_BUF_W-1:0] rd_buf,
    input logic [           `KPD_ROW_ADDR_W-1:0] rd_row,

    input logic                                   gat_valid,
    input logic                                   gat_ready,
    input logic [          `KPD_LLR_TDATA_W-1:0] gat_llr,
    input logic                                   gat_first,
    input logic                                   gat_last,
    input logic [                  `KPD_K_W-1:0] gat_k,
    input logic [                            2:0] gat_al,
    input logic [                `KPD_SEQ_W-1:0] gat_seq,

    input logic                                   rr_valid,
    input logic                                   rr_ready,
    input logic [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] rr_llr,
    input logic [         `KPD_LLRS_PER_BEAT-1:0] rr_frozen,
    input logic                                   rr_first,
    input logic                                   rr_last,
    input logic [               `KPD_NLOG_W-1:0] rr_nlog,
    input logic [                  `KPD_K_W-1:0] rr_k,
    input logic [                `KPD_SEQ_W-1:0] rr_seq,

    input logic                                   path_valid,
    input logic                                   path_ready,
    input logic [                  `KPD_KMAX-1:0] path_bits,
    input logic [                 `KPD_PM_W-1:0] path_pm,
    input logic                                   path_last,
    input logic [                `KPD_SEQ_W-1:0] path_seq,
    input logic [                  `KPD_K_W-1:0] path_k
);

  localparam int Contexts = `KPD_CELLS * `KPD_CTX_PER_CELL;

  // AXI4-Stream ports
  llr_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      s_axis_llr_tvalid && !s_axis_llr_tready |=> s_axis_llr_tvalid && $stable(s_axis_llr_tdata)
      && $stable(s_axis_llr_tuser) && $stable(s_axis_llr_tlast))
  else $error("LLR beat changed while waiting for tready");

  dci_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_dci_tvalid && !m_axis_dci_tready |=> m_axis_dci_tvalid && $stable(m_axis_dci_tdata)
      && $stable(m_axis_dci_tlast))
  else $error("result beat changed while waiting for tready");

  // APB
  apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("penable without psel");

  apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable && $stable(s_apb_paddr)
      && $stable(s_apb_pwrite) && $stable(s_apb_pwdata))
  else $error("APB setup phase not followed by its access phase");

  apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable && $stable(s_apb_paddr)
      && $stable(s_apb_pwrite) && $stable(s_apb_pwdata))
  else $error("APB access abandoned during a wait state");

  apb_ready_in_access :
  assert property (@(posedge clk) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else $error("pready outside the access phase");

  apb_error_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready)
  else $error("pslverr outside a completing access");

  // no handshake at a port in reset
  reset_llr :
  assert property (@(posedge clk) !dp_rst_n |-> !s_axis_llr_tready)
  else $error("s_axis_llr_tready high in reset");

  reset_dci :
  assert property (@(posedge clk) !rst_n |-> !m_axis_dci_tvalid)
  else $error("m_axis_dci_tvalid high in reset");

  reset_apb :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("s_apb_pready high in reset");

  // internal channels hold valid and payload until taken
  plan_req_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      plan_req_valid && !plan_req_ready |=> plan_req_valid && $stable(plan_req_cells)
      && $stable(plan_req_frame) && $stable(plan_req_slot) && $stable(plan_req_bwp))
  else $error("plan request changed while waiting");

  win_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      win_valid && !win_ready |=> win_valid && $stable(win_cell) && $stable(win_ctx) && $stable(win_slot)
      && $stable(win_first_sym) && $stable(win_last_sym))
  else $error("window changed while waiting");

  commit_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      commit_valid && !commit_ready |=> commit_valid && $stable(commit_cell) && $stable(commit_ctx)
      && $stable(commit_c_count) && $stable(commit_s_count))
  else $error("commit changed while waiting");

  job_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      job_valid && !job_ready |=> job_valid && $stable(job_desc) && $stable(job_geom) && $stable(job_cell)
      && $stable(job_ctx) && $stable(job_buf_valid) && $stable(job_buf) && $stable(job_seq)
      && $stable(job_last))
  else $error("job changed while waiting");

  job_needs_queue :
  assert property (@(posedge clk) disable iff (!dp_rst_n) job_valid && job_ready |-> !crcq_full)
  else $error("job taken while the CRC queue is full");

  rd_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(rd_buf) && $stable(rd_row))
  else $error("row read changed while waiting");

  gat_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      gat_valid && !gat_ready |=> gat_valid && $stable(gat_llr) && $stable(gat_first) && $stable(gat_last)
      && $stable(gat_k) && $stable(gat_al) && $stable(gat_seq))
  else $error("gathered beat changed while waiting");

  rr_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      rr_valid && !rr_ready |=> rr_valid && $stable(rr_llr) && $stable(rr_frozen) && $stable(rr_first)
      && $stable(rr_last) && $stable(rr_nlog) && $stable(rr_k) && $stable(rr_seq))
  else $error("channel LLR beat changed while waiting");

  path_stable :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      path_valid && !path_ready |=> path_valid && $stable(path_bits) && $stable(path_pm) && $stable(path_last)
      && $stable(path_seq) && $stable(path_k))
  else $error("path changed while waiting");

  // one verdict per job, counted per context
  logic [6:0] jobs_reg    [Contexts];
  logic [6:0] verdicts_reg[Contexts];
  logic [4:0] job_id;
  logic [4:0] verdict_id;
  logic       job_fire;

  assign job_id     = {job_cell, job_ctx};
  assign verdict_id = {verdict_cell, verdict_ctx};
  assign job_fire   = job_valid && job_ready;

  always_ff @(posedge clk) begin
    for (int id = 0; id < Contexts; id++) begin
      if (!dp_rst_n || (ctx_release_valid && ctx_release_id == id[4:0])) begin
        jobs_reg[id]     <= '0;
        verdicts_reg[id] <= '0;
      end else begin
        if (job_fire && job_id == id[4:0]) jobs_reg[id] <= jobs_reg[id] + 7'd1;
        if (verdict_valid && verdict_id == id[4:0]) verdicts_reg[id] <= verdicts_reg[id] + 7'd1;
      end
    end
  end

  verdict_has_job :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      verdict_valid |-> verdicts_reg[verdict_id] < jobs_reg[verdict_id])
  else $error("verdict for a context with no open job");

  release_after_verdicts :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      ctx_release_valid |-> jobs_reg[ctx_release_id] == verdicts_reg[ctx_release_id]
      && !(job_fire && job_id == ctx_release_id) && !(verdict_valid && verdict_id == ctx_release_id))
  else $error("context released before every job had its verdict");

endmodule

bind kpd_top kpd_top_checker u_kpd_top_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .dp_rst_n         (dp_rst_n),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_paddr      (s_apb_paddr),
    .s_apb_pwdata     (s_apb_pwdata),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .s_axis_llr_tvalid(s_axis_llr_tvalid),
    .s_axis_llr_tready(s_axis_llr_tready),
    .s_axis_llr_tdata (s_axis_llr_tdata),
    .s_axis_llr_tuser (s_axis_llr_tuser),
    .s_axis_llr_tlast (s_axis_llr_tlast),
    .m_axis_dci_tvalid(m_axis_dci_tvalid),
    .m_axis_dci_tready(m_axis_dci_tready),
    .m_axis_dci_tdata (m_axis_dci_tdata),
    .m_axis_dci_tlast (m_axis_dci_tlast),
    .plan_req_valid   (plan_req_valid),
    .plan_req_ready   (plan_req_ready),
    .plan_req_cells   (plan_req_cells),
    .plan_req_frame   (plan_req_frame),
    .plan_req_slot    (plan_req_slot),
    .plan_req_bwp     (plan_req_bwp),
    .win_valid        (win_valid),
    .win_ready        (win_ready),
    .win_cell         (win_cell),
    .win_ctx          (win_ctx),
    .win_slot         (win_slot),
    .win_first_sym    (win_first_sym),
    .win_last_sym     (win_last_sym),
    .commit_valid     (commit_valid),
    .commit_ready     (commit_ready),
    .commit_cell      (commit_cell),
    .commit_ctx       (commit_ctx),
    .commit_c_count   (commit_c_count),
    .commit_s_count   (commit_s_count),
    .job_valid        (job_valid),
    .job_ready        (job_ready),
    .job_desc         (job_desc),
    .job_geom         (job_geom),
    .job_cell         (job_cell),
    .job_ctx          (job_ctx),
    .job_buf_valid    (job_buf_valid),
    .job_buf          (job_buf),
    .job_seq          (job_seq),
    .job_last         (job_last),
    .crcq_full        (crcq_full),
    .verdict_valid    (verdict_valid),
    .verdict_cell     (verdict_cell),
    .verdict_ctx      (verdict_ctx),
    .ctx_release_valid(ctx_release_valid),
    .ctx_release_id   (ctx_release_id),
    .rd_valid         (rd_valid),
    .rd_ready         (rd_ready),
    .rd_buf           (rd_buf),
    .rd_row           (rd_row),
    .gat_valid        (gat_valid),
    .gat_ready        (gat_ready),
    .gat_llr          (gat_llr),
    .gat_first        (gat_first),
    .gat_last         (gat_last),
    .gat_k            (gat_k),
    .gat_al           (gat_al),
    .gat_seq          (gat_seq),
    .rr_valid         (rr_valid),
    .rr_ready         (rr_ready),
    .rr_llr           (rr_llr),
    .rr_frozen        (rr_frozen),
    .rr_first         (rr_first),
    .rr_last          (rr_last),
    .rr_nlog          (rr_nlog),
    .rr_k             (rr_k),
    .rr_seq           (rr_seq),
    .path_valid       (path_valid),
    .path_ready       (path_ready),
    .path_bits        (path_bits),
    .path_pm          (path_pm),
    .path_last        (path_last),
    .path_seq         (path_seq),
    .path_k           (path_k)
);
