// Job unit of kpd_ldpc: parameter derivation, packet pairing and CB commands
//
// kpd_ldpc_job_derive pops and derives the next job while this stage pairs
// and issues the one before it. Pairing waits for the beat at the front of
// rx and compares its tag with the job's own and with every later job still
// queued or held by the derive stage. rx, harq and out then each take their
// own commands in CB order from their own counter, so a full queue at one
// never holds back another. The next job is taken once all three are done.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_job (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // head of the job FIFO
    input  wire                                      job_valid,
    output wire                                      job_ready,
    input  wire [              `KPD_LDPC_DESC_W-1:0] job_desc,
    input  wire [                `KPD_LDPC_JOBS-1:0] queue_valid,
    input  wire [`KPD_LDPC_JOBS*`KPD_LDPC_TAG_W-1:0] queue_tags,
    // unbound beat at the front of rx
    input  wire                                      pkt_valid,
    input  wire [               `KPD_LDPC_TAG_W-1:0] pkt_tag,
    // commands
    output wire                                      rxc_valid,
    input  wire                                      rxc_ready,
    output wire [               `KPD_LDPC_RXC_W-1:0] rxc_data,
    output wire                                      hqc_valid,
    input  wire                                      hqc_ready,
    output wire [               `KPD_LDPC_HQC_W-1:0] hqc_data,
    output wire                                      outc_valid,
    input  wire                                      outc_ready,
    output wire [              `KPD_LDPC_OUTC_W-1:0] outc_data
);

  localparam DESC_W = `KPD_LDPC_DESC_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam JOBS = `KPD_LDPC_JOBS;
  localparam TBS_W = `KPD_LDPC_TBS_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam K_W = `KPD_LDPC_K_W;
  localparam ZC_W = `KPD_LDPC_ZC_W;
  localparam ILS_W = `KPD_LDPC_ILS_W;
  localparam NCB_W = `KPD_LDPC_NCB_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam ROW_W = `KPD_LDPC_ROW_W;
  localparam E_W = `KPD_LDPC_E_W;
  localparam ES_W = `KPD_LDPC_ES_W;
  localparam SEQ_W = `KPD_LDPC_SEQ_W;
  localparam ADDR_W = `KPD_LDPC_AXI_ADDR_W;
  localparam JOB_WORDS_W = `KPD_LDPC_JOB_WORDS_W;
  localparam STARTS_W = 8 * NCB_W;
  localparam STRIDE_W = 16;

  localparam [TBS_W-1:0] TBS_CRC16_MAX = 21'd3824;

  // issue stage states
  localparam [1:0] ST_EMPTY = 2'd0;
  localparam [1:0] ST_PAIR = 2'd1;
  localparam [1:0] ST_ISSUE = 2'd2;

  // what the pairing made of the job
  localparam [1:0] MODE_DECODE = 2'd0;
  localparam [1:0] MODE_DROP = 2'd1;
  localparam [1:0] MODE_MISSING = 2'd2;

  // derive stage
  wire                        held_valid;
  wire [           TAG_W-1:0] held_tag;
  wire                        prm_valid;
  wire                        prm_take;
  wire [          DESC_W-1:0] prm_desc;
  wire                        prm_error;
  wire [             C_W-1:0] prm_cbs;
  wire [             C_W-1:0] prm_split;
  wire [             K_W-1:0] prm_kprime;
  wire [            ZC_W-1:0] prm_zc;
  wire [           ILS_W-1:0] prm_ils;
  wire [             K_W-1:0] prm_filler;
  wire [           NCB_W-1:0] prm_ncbc;
  wire [          WORD_W-1:0] prm_old_len;
  wire [          WORD_W-1:0] prm_comb_len;
  wire [           ROW_W-1:0] prm_rows;
  wire [             E_W-1:0] prm_e_lo;
  wire [             E_W-1:0] prm_e_hi;
  wire [            ES_W-1:0] prm_es_lo;
  wire [            ES_W-1:0] prm_es_hi;
  wire [        STARTS_W-1:0] prm_starts_lo;
  wire [        STARTS_W-1:0] prm_starts_hi;
  wire [        STRIDE_W-1:0] prm_stride;
  wire [     JOB_WORDS_W-1:0] prm_job_words;

  // job being paired or issued
  reg  [                 1:0] state_reg;
  reg  [                 1:0] mode_reg;
  // The fields used up by the derivation are not read again here, and
  // synthesis removes their flops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [          DESC_W-1:0] desc_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                         error_reg;
  reg  [             C_W-1:0] cbs_reg;
  reg  [             C_W-1:0] split_reg;
  reg  [             K_W-1:0] kprime_reg;
  reg  [            ZC_W-1:0] zc_reg;
  reg  [           ILS_W-1:0] ils_reg;
  reg  [             K_W-1:0] filler_reg;
  reg  [           NCB_W-1:0] ncbc_reg;
  reg  [          WORD_W-1:0] old_len_reg;
  reg  [          WORD_W-1:0] comb_len_reg;
  reg  [           ROW_W-1:0] rows_reg;
  reg  [             E_W-1:0] e_lo_reg;
  reg  [             E_W-1:0] e_hi_reg;
  reg  [            ES_W-1:0] es_lo_reg;
  reg  [            ES_W-1:0] es_hi_reg;
  reg  [        STARTS_W-1:0] starts_lo_reg;
  reg  [        STARTS_W-1:0] starts_hi_reg;
  reg  [        STRIDE_W-1:0] stride_reg;
  reg  [     JOB_WORDS_W-1:0] job_words_reg;

  // pairing
  reg                         match_reg;
  reg                         missing_reg;
  wire                        own_tag;
  wire                        later_tag;
  wire [            JOBS-1:0] queue_hits;
  wire                        pair_take;

  // per-destination progress
  reg                         rx_busy_reg;
  reg                         hq_busy_reg;
  reg                         out_busy_reg;
  reg  [             C_W-1:0] rx_index_reg;
  reg  [             C_W-1:0] hq_index_reg;
  reg  [             C_W-1:0] out_index_reg;
  reg  [             C_W-1:0] last_index_reg;
  reg  [          ADDR_W-1:0] hq_addr_reg;
  reg  [           SEQ_W-1:0] seq_reg;
  reg  [           SEQ_W-1:0] job_seq_reg;
  wire                        rx_take;
  wire                        hq_take;
  wire                        out_take;
  wire                        issue_free;

  // descriptor fields
  wire [           TAG_W-1:0] d_tag = desc_reg[`KPD_LDPC_D_TAG];
  wire                        d_bg = desc_reg[`KPD_LDPC_D_BG];
  wire [                 3:0] d_qm = desc_reg[`KPD_LDPC_D_QM];
  wire [                 5:0] d_max_iter = desc_reg[`KPD_LDPC_D_MAX_ITER];
  wire                        d_et = desc_reg[`KPD_LDPC_D_ET];
  wire                        d_write_back = desc_reg[`KPD_LDPC_D_WRITE_BACK];
  wire [           TBS_W-1:0] d_tbs = desc_reg[`KPD_LDPC_D_TBS];
  wire [          WORD_W-1:0] d_stored_len = desc_reg[`KPD_LDPC_D_STORED_LEN];
  wire [                 3:0] d_cache = desc_reg[`KPD_LDPC_D_CACHE];
  wire [                 2:0] d_prot = desc_reg[`KPD_LDPC_D_PROT];

  // commands
  reg  [ `KPD_LDPC_CBP_W-1:0] cb_params;
  reg  [ `KPD_LDPC_RXC_W-1:0] rx_command;
  reg  [ `KPD_LDPC_HQC_W-1:0] hq_command;
  reg  [`KPD_LDPC_OUTC_W-1:0] out_command;
  wire                        rx_low;
  wire                        decode;
  wire [           SEQ_W-1:0] rx_seq;
  wire [           SEQ_W-1:0] out_seq;

  kpd_ldpc_job_derive u_derive (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_desc     (job_desc),
      .held_valid   (held_valid),
      .held_tag     (held_tag),
      .prm_valid    (prm_valid),
      .prm_take     (prm_take),
      .prm_desc     (prm_desc),
      .prm_error    (prm_error),
      .prm_cbs      (prm_cbs),
      .prm_split    (prm_split),
      .prm_kprime   (prm_kprime),
      .prm_zc       (prm_zc),
      .prm_ils      (prm_ils),
      .prm_filler   (prm_filler),
      .prm_ncbc     (prm_ncbc),
      .prm_old_len  (prm_old_len),
      .prm_comb_len (prm_comb_len),
      .prm_rows     (prm_rows),
      .prm_e_lo     (prm_e_lo),
      .prm_e_hi     (prm_e_hi),
      .prm_es_lo    (prm_es_lo),
      .prm_es_hi    (prm_es_hi),
      .prm_starts_lo(prm_starts_lo),
      .prm_starts_hi(prm_starts_hi),
      .prm_stride   (prm_stride),
      .prm_job_words(prm_job_words)
  );

  // take the next job once every command of this one has gone
  assign issue_free = state_reg == ST_EMPTY ||
      (state_reg == ST_ISSUE && !rx_busy_reg && !hq_busy_reg && !out_busy_reg);
  assign prm_take = prm_valid && issue_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_reg      <= {DESC_W{1'b0}};
      error_reg     <= 1'b0;
      cbs_reg       <= {C_W{1'b0}};
      split_reg     <= {C_W{1'b0}};
      kprime_reg    <= {K_W{1'b0}};
      zc_reg        <= {ZC_W{1'b0}};
      ils_reg       <= {ILS_W{1'b0}};
      filler_reg    <= {K_W{1'b0}};
      ncbc_reg      <= {NCB_W{1'b0}};
      old_len_reg   <= {WORD_W{1'b0}};
      comb_len_reg  <= {WORD_W{1'b0}};
      rows_reg      <= {ROW_W{1'b0}};
      e_lo_reg      <= {E_W{1'b0}};
      e_hi_reg      <= {E_W{1'b0}};
      es_lo_reg     <= {ES_W{1'b0}};
      es_hi_reg     <= {ES_W{1'b0}};
      starts_lo_reg <= {STARTS_W{1'b0}};
      starts_hi_reg <= {STARTS_W{1'b0}};
      stride_reg    <= {STRIDE_W{1'b0}};
      job_words_reg <= {JOB_WORDS_W{1'b0}};
    end else if (prm_take) begin
      desc_reg      <= prm_desc;
      error_reg     <= prm_error;
      cbs_reg       <= prm_cbs;
      split_reg     <= prm_split;
      kprime_reg    <= prm_kprime;
      zc_reg        <= prm_zc;
      ils_reg       <= prm_ils;
      filler_reg    <= prm_filler;
      ncbc_reg      <= prm_ncbc;
      old_len_reg   <= prm_old_len;
      comb_len_reg  <= prm_comb_len;
      rows_reg      <= prm_rows;
      e_lo_reg      <= prm_e_lo;
      e_hi_reg      <= prm_e_hi;
      es_lo_reg     <= prm_es_lo;
      es_hi_reg     <= prm_es_hi;
      starts_lo_reg <= prm_starts_lo;
      starts_hi_reg <= prm_starts_hi;
      stride_reg    <= prm_stride;
      job_words_reg <= prm_job_words;
    end
  end

  // Pairing. The decision is registered and acted on a cycle later. This is
  // safe because the beat at the front of rx cannot change while no command
  // is offered to rx, and pushes only turn a wait into a missing packet.
  genvar entry;
  generate
    for (entry = 0; entry < JOBS; entry = entry + 1) begin : g_queue
      assign queue_hits[entry] = queue_valid[entry] && queue_tags[entry*TAG_W+:TAG_W] == pkt_tag;
    end
  endgenerate

  assign own_tag   = pkt_tag == d_tag;
  assign later_tag = |queue_hits || (held_valid && held_tag == pkt_tag);
  assign pair_take = state_reg == ST_PAIR && (match_reg || missing_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg   <= 1'b0;
      missing_reg <= 1'b0;
    end else begin
      match_reg   <= state_reg == ST_PAIR && !pair_take && pkt_valid && own_tag;
      missing_reg <= state_reg == ST_PAIR && !pair_take && pkt_valid && !own_tag && later_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_EMPTY;
      mode_reg  <= MODE_DECODE;
    end else if (prm_take) begin
      state_reg <= ST_PAIR;
    end else if (pair_take) begin
      state_reg <= ST_ISSUE;
      if (missing_reg) mode_reg <= MODE_MISSING;
      else if (error_reg) mode_reg <= MODE_DROP;
      else mode_reg <= MODE_DECODE;
    end else if (issue_free) begin
      state_reg <= ST_EMPTY;
    end
  end

  // per-destination counters
  assign rx_take  = rxc_valid && rxc_ready;
  assign hq_take  = hqc_valid && hqc_ready;
  assign out_take = outc_valid && outc_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_busy_reg    <= 1'b0;
      hq_busy_reg    <= 1'b0;
      out_busy_reg   <= 1'b0;
      rx_index_reg   <= {C_W{1'b0}};
      hq_index_reg   <= {C_W{1'b0}};
      out_index_reg  <= {C_W{1'b0}};
      last_index_reg <= {C_W{1'b0}};
    end else if (pair_take) begin
      rx_busy_reg    <= match_reg;
      hq_busy_reg    <= match_reg && !error_reg;
      out_busy_reg   <= 1'b1;
      rx_index_reg   <= {C_W{1'b0}};
      hq_index_reg   <= {C_W{1'b0}};
      out_index_reg  <= {C_W{1'b0}};
      last_index_reg <= (match_reg && !error_reg) ? cbs_reg - 1'b1 : {C_W{1'b0}};
    end else begin
      if (rx_take) begin
        rx_index_reg <= rx_index_reg + 1'b1;
        rx_busy_reg  <= rx_index_reg != last_index_reg;
      end
      if (hq_take) begin
        hq_index_reg <= hq_index_reg + 1'b1;
        hq_busy_reg  <= hq_index_reg != last_index_reg;
      end
      if (out_take) begin
        out_index_reg <= out_index_reg + 1'b1;
        out_busy_reg  <= out_index_reg != last_index_reg;
      end
    end
  end

  // CB base address, base + r·stride
  always @(posedge clk) begin
    if (!rst_n) begin
      hq_addr_reg <= {ADDR_W{1'b0}};
    end else if (prm_take) begin
      hq_addr_reg <= prm_desc[`KPD_LDPC_D_BASE];
    end else if (hq_take) begin
      hq_addr_reg <= hq_addr_reg + {{(ADDR_W - STRIDE_W) {1'b0}}, stride_reg};
    end
  end

  // sequence numbers of decoded CBs
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg     <= {SEQ_W{1'b0}};
      job_seq_reg <= {SEQ_W{1'b0}};
    end else if (pair_take && match_reg && !error_reg) begin
      seq_reg     <= seq_reg + cbs_reg[SEQ_W-1:0];
      job_seq_reg <= seq_reg;
    end
  end

  // command fields
  assign decode  = mode_reg == MODE_DECODE;
  assign rx_low  = rx_index_reg < split_reg;
  assign rx_seq  = job_seq_reg + rx_index_reg[SEQ_W-1:0];
  assign out_seq = job_seq_reg + out_index_reg[SEQ_W-1:0];

  always @* begin
    cb_params                       = {`KPD_LDPC_CBP_W{1'b0}};
    cb_params[`KPD_LDPC_P_BG]       = d_bg;
    cb_params[`KPD_LDPC_P_ZC]       = zc_reg;
    cb_params[`KPD_LDPC_P_ILS]      = ils_reg;
    cb_params[`KPD_LDPC_P_KPRIME]   = kprime_reg;
    cb_params[`KPD_LDPC_P_FILLER]   = filler_reg;
    cb_params[`KPD_LDPC_P_NCBC]     = ncbc_reg;
    cb_params[`KPD_LDPC_P_COMB_LEN] = comb_len_reg;
    cb_params[`KPD_LDPC_P_ROWS]     = rows_reg;
    cb_params[`KPD_LDPC_P_MAX_ITER] = d_max_iter;
    cb_params[`KPD_LDPC_P_ET]       = d_et;
    cb_params[`KPD_LDPC_P_SEQ]      = rx_seq;
  end

  always @* begin
    rx_command                      = {`KPD_LDPC_RXC_W{1'b0}};
    rx_command[`KPD_LDPC_RXC_KIND]  = decode ? `KPD_LDPC_KIND_CB : `KPD_LDPC_KIND_DROP;
    rx_command[`KPD_LDPC_RXC_TAG]   = d_tag;
    rx_command[`KPD_LDPC_RXC_FIRST] = rx_index_reg == {C_W{1'b0}};
    rx_command[`KPD_LDPC_RXC_LAST]  = rx_index_reg == last_index_reg;
    if (decode) begin
      rx_command[`KPD_LDPC_RXC_E]          = rx_low ? e_lo_reg : e_hi_reg;
      rx_command[`KPD_LDPC_RXC_QM]         = d_qm;
      rx_command[`KPD_LDPC_RXC_E_STREAM]   = rx_low ? es_lo_reg : es_hi_reg;
      rx_command[`KPD_LDPC_RXC_STARTS]     = rx_low ? starts_lo_reg : starts_hi_reg;
      rx_command[`KPD_LDPC_RXC_OLD_LEN]    = old_len_reg;
      rx_command[`KPD_LDPC_RXC_WRITE_BACK] = d_write_back;
      rx_command[`KPD_LDPC_RXC_CBP]        = cb_params;
    end
  end

  always @* begin
    hq_command                          = {`KPD_LDPC_HQC_W{1'b0}};
    hq_command[`KPD_LDPC_HQC_ADDR]      = hq_addr_reg;
    hq_command[`KPD_LDPC_HQC_RD_LEN]    = old_len_reg;
    hq_command[`KPD_LDPC_HQC_WR_LEN]    = d_write_back ? comb_len_reg : {WORD_W{1'b0}};
    hq_command[`KPD_LDPC_HQC_FIRST]     = hq_index_reg == {C_W{1'b0}};
    hq_command[`KPD_LDPC_HQC_LAST]      = hq_index_reg == last_index_reg;
    hq_command[`KPD_LDPC_HQC_JOB_WORDS] = job_words_reg;
    hq_command[`KPD_LDPC_HQC_CACHE]     = d_cache;
    hq_command[`KPD_LDPC_HQC_PROT]      = d_prot;
  end

  // Drop and missing commands carry only the tag and the stored length.
  always @* begin
    out_command                            = {`KPD_LDPC_OUTC_W{1'b0}};
    out_command[`KPD_LDPC_OUTC_TAG]        = d_tag;
    out_command[`KPD_LDPC_OUTC_FIRST]      = out_index_reg == {C_W{1'b0}};
    out_command[`KPD_LDPC_OUTC_LAST]       = out_index_reg == last_index_reg;
    out_command[`KPD_LDPC_OUTC_STORED_LEN] = d_stored_len;
    case (mode_reg)
      MODE_DECODE: begin
        out_command[`KPD_LDPC_OUTC_KIND]   = `KPD_LDPC_OUT_CB;
        out_command[`KPD_LDPC_OUTC_SEQ]    = out_seq;
        out_command[`KPD_LDPC_OUTC_KPRIME] = kprime_reg;
        out_command[`KPD_LDPC_OUTC_CBS]    = cbs_reg;
        out_command[`KPD_LDPC_OUTC_TBS]    = d_tbs;
        out_command[`KPD_LDPC_OUTC_CRC24A] = d_tbs > TBS_CRC16_MAX;
        if (d_write_back) out_command[`KPD_LDPC_OUTC_STORED_LEN] = comb_len_reg;
      end
      MODE_DROP: out_command[`KPD_LDPC_OUTC_KIND] = `KPD_LDPC_OUT_DROP;
      default:   out_command[`KPD_LDPC_OUTC_KIND] = `KPD_LDPC_OUT_MISSING;
    endcase
  end

  assign rxc_valid  = rx_busy_reg;
  assign rxc_data   = rx_command;
  assign hqc_valid  = hq_busy_reg;
  assign hqc_data   = hq_command;
  assign outc_valid = out_busy_reg;
  assign outc_data  = out_command;

endmodule
