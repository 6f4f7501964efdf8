// Job handshake, verdict and release checks of kpd_sched
`include "kpd_defs.vh"

module kpd_sched_checker (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      m_job_valid,
    input wire                      m_job_ready,
    input wire [              255:0] m_job_payload,
    input wire                      crcq_full,
    input wire                      s_commit_valid,
    input wire                      s_commit_ready,
    input wire [`KPD_CTX_ID_W-1:0]  commit_id,
    input wire [`KPD_CTX_ID_W-1:0]  job_id,
    input wire                      verdict_valid,
    input wire [`KPD_CTX_ID_W-1:0]  verdict_id,
    input wire                      ctx_release_valid,
    input wire [`KPD_CTX_ID_W-1:0]  ctx_release_id
);

  localparam CONTEXTS = 32;

  // decodes issued and not yet answered, per context
  reg     [8:0] open_reg [0:CONTEXTS-1];
  reg     [CONTEXTS-1:0] live_reg;
  integer ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {CONTEXTS{1'b0}};
      for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) open_reg[ctx] <= 9'd0;
    end else begin
      for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
        if ((m_job_valid && m_job_ready && job_id == ctx) &&
            !(verdict_valid && verdict_id == ctx)) begin
          open_reg[ctx] <= open_reg[ctx] + 9'd1;
        end else if (!(m_job_valid && m_job_ready && job_id == ctx) &&
                     (verdict_valid && verdict_id == ctx)) begin
          open_reg[ctx] <= open_reg[ctx] - 9'd1;
        end
      end
      if (s_commit_valid && s_commit_ready) live_reg[commit_id] <= 1'b1;
      if (ctx_release_valid) live_reg[ctx_release_id] <= 1'b0;
    end
  end

  property p_job_hold;
    @(posedge clk) disable iff (!rst_n)
    m_job_valid && !m_job_ready |=> m_job_valid && $stable(m_job_payload);
  endproperty
  a_job_hold : assert property (p_job_hold);

  property p_job_offer_not_full;
    @(posedge clk) disable iff (!rst_n)
    $rose(m_job_valid) |-> !$past(crcq_full);
  endproperty
  a_job_offer_not_full : assert property (p_job_offer_not_full);

  property p_verdict_issued;
    @(posedge clk) disable iff (!rst_n)
    verdict_valid |-> open_reg[verdict_id] != 9'd0;
  endproperty
  a_verdict_issued : assert property (p_verdict_issued);

  property p_release_once;
    @(posedge clk) disable iff (!rst_n)
    ctx_release_valid |-> live_reg[ctx_release_id];
  endproperty
  a_release_once : assert property (p_release_once);

  property p_release_answered;
    @(posedge clk) disable iff (!rst_n)
    ctx_release_valid |-> open_reg[ctx_release_id] == 9'd0;
  endproperty
  a_release_answered : assert property (p_release_answered);

endmodule

bind kpd_sched kpd_sched_checker u_sched_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_job_valid      (m_job_valid),
    .m_job_ready      (m_job_ready),
    .m_job_payload    ({m_job_desc, m_job_geom[123:0], m_job_cell, m_job_ctx, m_job_buf_valid,
                        m_job_buf, m_job_seq, m_job_last, 51'd0}),
    .crcq_full        (crcq_full),
    .s_commit_valid   (s_commit_valid),
    .s_commit_ready   (s_commit_ready),
    .commit_id        ({s_commit_cell, s_commit_ctx}),
    .job_id           ({m_job_cell, m_job_ctx}),
    .verdict_valid    (verdict_valid),
    .verdict_id       ({verdict_cell, verdict_ctx}),
    .ctx_release_valid(ctx_release_valid),
    .ctx_release_id   (ctx_release_id)
);
