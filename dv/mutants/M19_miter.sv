// Scheduler against its M19 copy, sharing every input and the RAM read data
`include "kpd_defs.vh"

module M19_miter (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        desc_wr_en,
    input wire [`KPD_DESC_ADDR_W-1:0] desc_wr_addr,
    input wire [     `KPD_DESC_W-1:0] desc_wr_data,
    input wire                        snap_wr_en,
    input wire [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr,
    input wire [                31:0] snap_wr_data,
    input wire                        s_commit_valid,
    input wire [     `KPD_CELL_W-1:0] s_commit_cell,
    input wire [      `KPD_CTX_W-1:0] s_commit_ctx,
    input wire [                 6:0] s_commit_c_count,
    input wire [                 6:0] s_commit_s_count,
    input wire                        prog_valid,
    input wire [     `KPD_CELL_W-1:0] prog_cell,
    input wire [      `KPD_CTX_W-1:0] prog_ctx,
    input wire                        prog_bound,
    input wire [      `KPD_BUF_W-1:0] prog_buf,
    input wire [      `KPD_SYM_W-1:0] prog_sym,
    input wire                        prog_closed,
    input wire                        m_job_ready,
    input wire                        crcq_full,
    input wire                        verdict_valid,
    input wire [     `KPD_CELL_W-1:0] verdict_cell,
    input wire [      `KPD_CTX_W-1:0] verdict_ctx
);

  localparam OUT_W = 1 + 2 + `KPD_CELL_W + `KPD_CTX_W + `KPD_DESC_W + `KPD_GEOM_W + `KPD_CELL_W +
      `KPD_CTX_W + 1 + `KPD_BUF_W + `KPD_SEQ_W + 1 + 1 + `KPD_CTX_ID_W + 1;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] mutant_out;

  // both copies
  kpd_sched u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_wr_en       (desc_wr_en),
      .desc_wr_addr     (desc_wr_addr),
      .desc_wr_data     (desc_wr_data),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ready   (gold_out[0]),
      .s_commit_cell    (s_commit_cell),
      .s_commit_ctx     (s_commit_ctx),
      .s_commit_c_count (s_commit_c_count),
      .s_commit_s_count (s_commit_s_count),
      .prog_valid       (prog_valid),
      .prog_cell        (prog_cell),
      .prog_ctx         (prog_ctx),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .cancel_valid     (gold_out[1]),
      .cancel_cell      (gold_out[2+:`KPD_CELL_W]),
      .cancel_ctx       (gold_out[2+`KPD_CELL_W+:`KPD_CTX_W]),
      .m_job_valid      (gold_out[2+`KPD_CELL_W+`KPD_CTX_W]),
      .m_job_ready      (m_job_ready),
      .m_job_desc       (gold_out[3+`KPD_CELL_W+`KPD_CTX_W+:`KPD_DESC_W]),
      .m_job_geom       (gold_out[3+`KPD_CELL_W+`KPD_CTX_W+`KPD_DESC_W+:`KPD_GEOM_W]),
      .m_job_cell       (gold_out[3+`KPD_CELL_W+`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+:`KPD_CELL_W]),
      .m_job_ctx        (gold_out[3+2*`KPD_CELL_W+`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+:`KPD_CTX_W]),
      .m_job_buf_valid  (gold_out[3+2*`KPD_CELL_W+2*`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W]),
      .m_job_buf        (gold_out[4+2*`KPD_CELL_W+2*`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+:`KPD_BUF_W]),
      .m_job_seq        (gold_out[4+2*`KPD_CELL_W+2*`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+`KPD_BUF_W+:`KPD_SEQ_W]),
      .m_job_last       (gold_out[OUT_W-3-`KPD_CTX_ID_W]),
      .crcq_full        (crcq_full),
      .verdict_valid    (verdict_valid),
      .verdict_cell     (verdict_cell),
      .verdict_ctx      (verdict_ctx),
      .ctx_release_valid(gold_out[OUT_W-2-`KPD_CTX_ID_W]),
      .ctx_release_id   (gold_out[OUT_W-1-`KPD_CTX_ID_W+:`KPD_CTX_ID_W]),
      .busy             (gold_out[OUT_W-1])
  );

  kpd_sched_mutant u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_wr_en       (desc_wr_en),
      .desc_wr_addr     (desc_wr_addr),
      .desc_wr_data     (desc_wr_data),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ready   (mutant_out[0]),
      .s_commit_cell    (s_commit_cell),
      .s_commit_ctx     (s_commit_ctx),
      .s_commit_c_count (s_commit_c_count),
      .s_commit_s_count (s_commit_s_count),
      .prog_valid       (prog_valid),
      .prog_cell        (prog_cell),
      .prog_ctx         (prog_ctx),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .cancel_valid     (mutant_out[1]),
      .cancel_cell      (mutant_out[2+:`KPD_CELL_W]),
      .cancel_ctx       (mutant_out[2+`KPD_CELL_W+:`KPD_CTX_W]),
      .m_job_valid      (mutant_out[2+`KPD_CELL_W+`KPD_CTX_W]),
      .m_job_ready      (m_job_ready),
      .m_job_desc       (mutant_out[3+`KPD_CELL_W+`KPD_CTX_W+:`KPD_DESC_W]),
      .m_job_geom       (mutant_out[3+`KPD_CELL_W+`KPD_CTX_W+`KPD_DESC_W+:`KPD_GEOM_W]),
      .m_job_cell       (mutant_out[3+`KPD_CELL_W+`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+:`KPD_CELL_W]),
      .m_job_ctx        (mutant_out[3+2*`KPD_CELL_W+`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+:`KPD_CTX_W]),
      .m_job_buf_valid  (mutant_out[3+2*`KPD_CELL_W+2*`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W]),
      .m_job_buf        (mutant_out[4+2*`KPD_CELL_W+2*`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+:`KPD_BUF_W]),
      .m_job_seq        (mutant_out[4+2*`KPD_CELL_W+2*`KPD_CTX_W+`KPD_DESC_W+`KPD_GEOM_W+`KPD_BUF_W+:`KPD_SEQ_W]),
      .m_job_last       (mutant_out[OUT_W-3-`KPD_CTX_ID_W]),
      .crcq_full        (crcq_full),
      .verdict_valid    (verdict_valid),
      .verdict_cell     (verdict_cell),
      .verdict_ctx      (verdict_ctx),
      .ctx_release_valid(mutant_out[OUT_W-2-`KPD_CTX_ID_W]),
      .ctx_release_id   (mutant_out[OUT_W-1-`KPD_CTX_ID_W+:`KPD_CTX_ID_W]),
      .busy             (mutant_out[OUT_W-1])
  );

  // release id only counts while its valid is asserted
  localparam ID_LSB = OUT_W - 1 - `KPD_CTX_ID_W;
  localparam VALID_BIT = OUT_W - 2 - `KPD_CTX_ID_W;

  function [OUT_W-1:0] seen;
    input [OUT_W-1:0] out;
    begin
      seen = out;
`ifndef UNMASKED
      if (!out[VALID_BIT]) seen[ID_LSB+:`KPD_CTX_ID_W] = {`KPD_CTX_ID_W{1'b0}};
`endif
    end
  endfunction

  wire [OUT_W-1:0] gold_seen = seen(gold_out);
  wire [OUT_W-1:0] mutant_seen = seen(mutant_out);

  // Both copies power up in the same state, apart from the release id. The
  // job payload registers have no reset, and the capture strobes before the
  // reset would otherwise load them differently. The same equalities are
  // asserted after the reset as the induction invariant.
  wire payload_same = (u_gold.job_desc_reg == u_mutant.job_desc_reg) &&
      (u_gold.job_crnti_reg == u_mutant.job_crnti_reg) &&
      (u_gold.job_win_sym_reg == u_mutant.job_win_sym_reg) &&
      (u_gold.job_cs0_reg == u_mutant.job_cs0_reg) && (u_gold.job_cs1_reg == u_mutant.job_cs1_reg) &&
      (u_gold.job_cs2_reg == u_mutant.job_cs2_reg) && (u_gold.job_cs3_reg == u_mutant.job_cs3_reg) &&
      (u_gold.job_buf_valid_reg == u_mutant.job_buf_valid_reg) &&
      (u_gold.job_buf_reg == u_mutant.job_buf_reg) && (u_gold.job_last_reg == u_mutant.job_last_reg);

  wire control_same = (u_gold.state_reg == u_mutant.state_reg) && (u_gold.sel_reg == u_mutant.sel_reg) &&
      (u_gold.seq_reg == u_mutant.seq_reg) && (u_gold.outstanding_reg == u_mutant.outstanding_reg) &&
      (u_gold.desc_capture_reg == u_mutant.desc_capture_reg) &&
      (u_gold.snap_capture_reg == u_mutant.snap_capture_reg) &&
      (u_gold.snap_capture_tag_reg == u_mutant.snap_capture_tag_reg) &&
      (u_gold.committed_reg == u_mutant.committed_reg) && (u_gold.bound_reg == u_mutant.bound_reg) &&
      (u_gold.closed_reg == u_mutant.closed_reg) && (u_gold.next_valid_reg == u_mutant.next_valid_reg) &&
      (u_gold.cancel_valid_reg == u_mutant.cancel_valid_reg) &&
      (u_gold.cancel_cell_reg == u_mutant.cancel_cell_reg) &&
      (u_gold.cancel_ctx_reg == u_mutant.cancel_ctx_reg) &&
      (u_gold.release_valid_reg == u_mutant.release_valid_reg);

  reg     table_same;
  integer entry;

  always @(*) begin
    table_same = 1'b1;
    for (entry = 0; entry < `KPD_CELLS * `KPD_CTX_PER_CELL; entry = entry + 1) begin
      if ((u_gold.total_reg[entry] != u_mutant.total_reg[entry]) ||
          (u_gold.c_count_reg[entry] != u_mutant.c_count_reg[entry]) ||
          (u_gold.c_issued_reg[entry] != u_mutant.c_issued_reg[entry]) ||
          (u_gold.s_issued_reg[entry] != u_mutant.s_issued_reg[entry]) ||
          (u_gold.issued_reg[entry] != u_mutant.issued_reg[entry]) ||
          (u_gold.verdicts_reg[entry] != u_mutant.verdicts_reg[entry]) ||
          (u_gold.buf_reg[entry] != u_mutant.buf_reg[entry]) ||
          (u_gold.sym_reg[entry] != u_mutant.sym_reg[entry]) ||
          (u_gold.next_last_reg[entry] != u_mutant.next_last_reg[entry]) ||
          (u_gold.u_age.older_reg[entry] != u_mutant.u_age.older_reg[entry]))
        table_same = 1'b0;
    end
  end

  // common reset, then compare
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
      assume (payload_same && control_same && table_same);
    end else begin
      assert (gold_seen == mutant_seen);
`ifndef UNMASKED
      assert (payload_same);
      assert (control_same);
      assert (table_same);
`endif
    end
  end

endmodule
