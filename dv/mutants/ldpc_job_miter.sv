// Job unit of kpd_ldpc against its M65 or M69 copy, sharing every input
`include "kpd_ldpc_defs.vh"

`define LDPC_JOB_SAME(name) (u_gold.name == u_mutant.name)

module ldpc_job_miter (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire                                      job_valid,
    input wire [              `KPD_LDPC_DESC_W-1:0] job_desc,
    input wire [                `KPD_LDPC_JOBS-1:0] queue_valid,
    input wire [`KPD_LDPC_JOBS*`KPD_LDPC_TAG_W-1:0] queue_tags,
    input wire                                      pkt_valid,
    input wire [               `KPD_LDPC_TAG_W-1:0] pkt_tag,
    input wire                                      rxc_ready,
    input wire                                      hqc_ready,
    input wire                                      outc_ready
);

  localparam [1:0] ST_EMPTY = 2'd0;
  localparam [1:0] MODE_DECODE = 2'd0;

  // outputs of both copies
  wire                          gold_job_ready;
  wire                          gold_rxc_valid;
  wire [ `KPD_LDPC_RXC_W-1:0] gold_rxc_data;
  wire                          gold_hqc_valid;
  wire [ `KPD_LDPC_HQC_W-1:0] gold_hqc_data;
  wire                          gold_outc_valid;
  wire [`KPD_LDPC_OUTC_W-1:0] gold_outc_data;
  wire                          mutant_job_ready;
  wire                          mutant_rxc_valid;
  wire [ `KPD_LDPC_RXC_W-1:0] mutant_rxc_data;
  wire                          mutant_hqc_valid;
  wire [ `KPD_LDPC_HQC_W-1:0] mutant_hqc_data;
  wire                          mutant_outc_valid;
  wire [`KPD_LDPC_OUTC_W-1:0] mutant_outc_data;

  kpd_ldpc_job u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (gold_job_ready),
      .job_desc   (job_desc),
      .queue_valid(queue_valid),
      .queue_tags (queue_tags),
      .pkt_valid  (pkt_valid),
      .pkt_tag    (pkt_tag),
      .rxc_valid  (gold_rxc_valid),
      .rxc_ready  (rxc_ready),
      .rxc_data   (gold_rxc_data),
      .hqc_valid  (gold_hqc_valid),
      .hqc_ready  (hqc_ready),
      .hqc_data   (gold_hqc_data),
      .outc_valid (gold_outc_valid),
      .outc_ready (outc_ready),
      .outc_data  (gold_outc_data)
  );

  kpd_ldpc_job_mutant u_mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (mutant_job_ready),
      .job_desc   (job_desc),
      .queue_valid(queue_valid),
      .queue_tags (queue_tags),
      .pkt_valid  (pkt_valid),
      .pkt_tag    (pkt_tag),
      .rxc_valid  (mutant_rxc_valid),
      .rxc_ready  (rxc_ready),
      .rxc_data   (mutant_rxc_data),
      .hqc_valid  (mutant_hqc_valid),
      .hqc_ready  (hqc_ready),
      .hqc_data   (mutant_hqc_data),
      .outc_valid (mutant_outc_valid),
      .outc_ready (outc_ready),
      .outc_data  (mutant_outc_data)
  );

  // A command's data only counts while its valid is asserted, because every
  // command FIFO of the block writes on valid and ready. M65 can change
  // hqc_data, M69 rxc_data and outc_data, so those are masked, and STRICT
  // compares them in every cycle, which must fail.
  wire rx_data_same = (gold_rxc_data == mutant_rxc_data);
  wire hq_data_same = (gold_hqc_data == mutant_hqc_data);
  wire out_data_same = (gold_outc_data == mutant_outc_data);

`ifdef STRICT
  wire data_same = rx_data_same && hq_data_same && out_data_same;
`elsif MUTANT_M65
  wire data_same = rx_data_same && (!gold_hqc_valid || hq_data_same) && out_data_same;
`else
  wire data_same = (!gold_rxc_valid || rx_data_same) && hq_data_same &&
      (!gold_outc_valid || out_data_same);
`endif

  wire handshakes_same = (gold_job_ready == mutant_job_ready) &&
      (gold_rxc_valid == mutant_rxc_valid) && (gold_hqc_valid == mutant_hqc_valid) &&
      (gold_outc_valid == mutant_outc_valid);

  // issue stage
  wire issue_same = `LDPC_JOB_SAME(state_reg) && `LDPC_JOB_SAME(mode_reg) &&
      `LDPC_JOB_SAME(match_reg) && `LDPC_JOB_SAME(missing_reg) &&
      `LDPC_JOB_SAME(rx_busy_reg) && `LDPC_JOB_SAME(hq_busy_reg) &&
      `LDPC_JOB_SAME(out_busy_reg) && `LDPC_JOB_SAME(rx_index_reg) &&
      `LDPC_JOB_SAME(hq_index_reg) && `LDPC_JOB_SAME(out_index_reg) &&
      `LDPC_JOB_SAME(last_index_reg) && `LDPC_JOB_SAME(hq_addr_reg) && `LDPC_JOB_SAME(seq_reg);

  wire params_same = `LDPC_JOB_SAME(desc_reg) && `LDPC_JOB_SAME(error_reg) &&
      `LDPC_JOB_SAME(cbs_reg) && `LDPC_JOB_SAME(split_reg) && `LDPC_JOB_SAME(kprime_reg) &&
      `LDPC_JOB_SAME(zc_reg) && `LDPC_JOB_SAME(ils_reg) && `LDPC_JOB_SAME(filler_reg) &&
      `LDPC_JOB_SAME(ncbc_reg) && `LDPC_JOB_SAME(old_len_reg) && `LDPC_JOB_SAME(comb_len_reg) &&
      `LDPC_JOB_SAME(rows_reg) && `LDPC_JOB_SAME(e_lo_reg) && `LDPC_JOB_SAME(e_hi_reg) &&
      `LDPC_JOB_SAME(es_lo_reg) && `LDPC_JOB_SAME(es_hi_reg) && `LDPC_JOB_SAME(starts_lo_reg) &&
      `LDPC_JOB_SAME(starts_hi_reg) && `LDPC_JOB_SAME(stride_reg);

  // derive stage, divider and lifting size
  wire derive_same = `LDPC_JOB_SAME(u_derive.state_reg) && `LDPC_JOB_SAME(u_derive.error_reg) &&
      `LDPC_JOB_SAME(u_derive.desc_reg) && `LDPC_JOB_SAME(u_derive.b_reg) &&
      `LDPC_JOB_SAME(u_derive.nlqm_reg) && `LDPC_JOB_SAME(u_derive.kb_code_reg) &&
      `LDPC_JOB_SAME(u_derive.segmented_reg) && `LDPC_JOB_SAME(u_derive.c_reg) &&
      `LDPC_JOB_SAME(u_derive.kprime_reg) && `LDPC_JOB_SAME(u_derive.zc_reg) &&
      `LDPC_JOB_SAME(u_derive.ils_reg) && `LDPC_JOB_SAME(u_derive.k_reg) &&
      `LDPC_JOB_SAME(u_derive.n_reg) && `LDPC_JOB_SAME(u_derive.filler_reg) &&
      `LDPC_JOB_SAME(u_derive.k_punct_reg) && `LDPC_JOB_SAME(u_derive.kp_punct_reg) &&
      `LDPC_JOB_SAME(u_derive.ncb_reg) && `LDPC_JOB_SAME(u_derive.ncbc_reg) &&
      `LDPC_JOB_SAME(u_derive.q_reg) && `LDPC_JOB_SAME(u_derive.qc_reg) &&
      `LDPC_JOB_SAME(u_derive.qc_hi_reg) && `LDPC_JOB_SAME(u_derive.rc_reg) &&
      `LDPC_JOB_SAME(u_derive.split_reg) && `LDPC_JOB_SAME(u_derive.es_lo_reg) &&
      `LDPC_JOB_SAME(u_derive.es_hi_reg) && `LDPC_JOB_SAME(u_derive.e_lo_reg) &&
      `LDPC_JOB_SAME(u_derive.e_hi_reg) && `LDPC_JOB_SAME(u_derive.k0_reg) &&
      `LDPC_JOB_SAME(u_derive.k0p_reg) && `LDPC_JOB_SAME(u_derive.w_reg) &&
      `LDPC_JOB_SAME(u_derive.old_reg) && `LDPC_JOB_SAME(u_derive.lc_reg) &&
      `LDPC_JOB_SAME(u_derive.pos_reg) && `LDPC_JOB_SAME(u_derive.rows_reg) &&
      `LDPC_JOB_SAME(u_derive.step_lo_reg) && `LDPC_JOB_SAME(u_derive.step_hi_reg) &&
      `LDPC_JOB_SAME(u_derive.start_lo_reg) && `LDPC_JOB_SAME(u_derive.start_hi_reg) &&
      `LDPC_JOB_SAME(u_derive.starts_lo_reg) && `LDPC_JOB_SAME(u_derive.starts_hi_reg) &&
      `LDPC_JOB_SAME(u_derive.stream_reg) && `LDPC_JOB_SAME(u_derive.stride_reg) &&
      `LDPC_JOB_SAME(u_derive.job_words_reg);

  wire helpers_same = `LDPC_JOB_SAME(u_derive.u_div.busy_reg) &&
      `LDPC_JOB_SAME(u_derive.u_div.done_reg) && `LDPC_JOB_SAME(u_derive.u_div.count_reg) &&
      `LDPC_JOB_SAME(u_derive.u_div.d1_reg) && `LDPC_JOB_SAME(u_derive.u_div.d2_reg) &&
      `LDPC_JOB_SAME(u_derive.u_div.d3_reg) && `LDPC_JOB_SAME(u_derive.u_div.rem_reg) &&
      `LDPC_JOB_SAME(u_derive.u_div.work_reg) && `LDPC_JOB_SAME(u_derive.u_lift.fits_reg) &&
      `LDPC_JOB_SAME(u_derive.u_lift.ils_reg) && `LDPC_JOB_SAME(u_derive.u_lift.zc_reg);

  wire words_same = `LDPC_JOB_SAME(job_words_reg);
  wire job_seq_same = `LDPC_JOB_SAME(job_seq_reg);

  // The mutated register may differ only until it is first written. M65's
  // job words are written by every taken job, and before that no job is
  // issued. M69's sequence number is written by every job that pairs for a
  // decode, and before that no decode command is offered.
`ifdef STRICT
  wire mutated_same = words_same && job_seq_same;
`elsif MUTANT_M65
  wire mutated_same = job_seq_same &&
      (words_same || (u_gold.state_reg == ST_EMPTY && !u_gold.hq_busy_reg));
`else
  wire mutated_same = words_same && (job_seq_same || u_gold.mode_reg != MODE_DECODE ||
      (!u_gold.rx_busy_reg && !u_gold.out_busy_reg));
`endif

  // Every register is reset, so the first cycle is a common reset. Both
  // copies are also taken to power up equal, which the reset makes moot but
  // which lets the register equalities be asserted in every cycle, where
  // the induction takes them as plain facts about the earlier steps.
  wire registers_same = issue_same && params_same && derive_same && helpers_same;

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
      assume (registers_same && words_same && job_seq_same);
    end else begin
      assert (handshakes_same && data_same);
    end
    assert (registers_same);
    assert (mutated_same);
  end

endmodule
