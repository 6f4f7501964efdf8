// TB and CB parameters of one job, derived step by step with one divider
//
// We pop the head job into a register of our own and walk the derivation of
// TS 38.212 sections 5.2.2, 5.3.2 and 5.4.2 one step a state, starting the
// shared radix-4 divider for every quotient. Each descriptor check is made
// as soon as its operands are known and the first failing one ends the walk.
// The result waits in DONE until the issue stage takes it, after which the
// next job is popped at once.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_job_derive (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             job_valid,
    output wire                             job_ready,
    input  wire [     `KPD_LDPC_DESC_W-1:0] job_desc,
    output wire                             held_valid,
    output wire [      `KPD_LDPC_TAG_W-1:0] held_tag,
    output wire                             prm_valid,
    input  wire                             prm_take,
    output wire [     `KPD_LDPC_DESC_W-1:0] prm_desc,
    output wire                             prm_error,
    output wire [        `KPD_LDPC_C_W-1:0] prm_cbs,
    output wire [        `KPD_LDPC_C_W-1:0] prm_split,
    output wire [        `KPD_LDPC_K_W-1:0] prm_kprime,
    output wire [       `KPD_LDPC_ZC_W-1:0] prm_zc,
    output wire [      `KPD_LDPC_ILS_W-1:0] prm_ils,
    output wire [        `KPD_LDPC_K_W-1:0] prm_filler,
    output wire [      `KPD_LDPC_NCB_W-1:0] prm_ncbc,
    output wire [     `KPD_LDPC_WORD_W-1:0] prm_old_len,
    output wire [     `KPD_LDPC_WORD_W-1:0] prm_comb_len,
    output wire [      `KPD_LDPC_ROW_W-1:0] prm_rows,
    output wire [        `KPD_LDPC_E_W-1:0] prm_e_lo,
    output wire [        `KPD_LDPC_E_W-1:0] prm_e_hi,
    output wire [       `KPD_LDPC_ES_W-1:0] prm_es_lo,
    output wire [       `KPD_LDPC_ES_W-1:0] prm_es_hi,
    output wire [    8*`KPD_LDPC_NCB_W-1:0] prm_starts_lo,
    output wire [    8*`KPD_LDPC_NCB_W-1:0] prm_starts_hi,
    output wire [                     15:0] prm_stride,
    output wire [`KPD_LDPC_JOB_WORDS_W-1:0] prm_job_words
);

  localparam DESC_W = `KPD_LDPC_DESC_W;
  localparam TBS_W = `KPD_LDPC_TBS_W;
  localparam G_W = `KPD_LDPC_G_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam K_W = `KPD_LDPC_K_W;
  localparam ZC_W = `KPD_LDPC_ZC_W;
  localparam ILS_W = `KPD_LDPC_ILS_W;
  localparam NCB_W = `KPD_LDPC_NCB_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam ROW_W = `KPD_LDPC_ROW_W;
  localparam E_W = `KPD_LDPC_E_W;
  localparam ES_W = `KPD_LDPC_ES_W;
  localparam JOB_WORDS_W = `KPD_LDPC_JOB_WORDS_W;
  localparam STREAMS = 8;
  localparam STARTS_W = STREAMS * NCB_W;

  // divider and wide intermediate widths
  localparam DIVIDEND_W = 24;
  localparam DIVISOR_W = 15;
  localparam Q_W = 24;
  localparam EW_W = 25;
  localparam STRIDE_W = 16;
  localparam M_W = 6;

  localparam [TBS_W-1:0] TBS_MIN = 21'd24;
  localparam [TBS_W-1:0] TBS_MAX = `KPD_LDPC_TBS_MAX;
  localparam [TBS_W-1:0] TBS_CRC16_MAX = 21'd3824;
  localparam [TBS_W-1:0] KCB_BG1 = 21'd8448;
  localparam [TBS_W-1:0] KCB_BG2 = 21'd3840;
  localparam [ROW_W-1:0] ROWS_MIN = 6'd4;
  localparam [ROW_W-1:0] ROWS_BG1 = `KPD_LDPC_ROWS_BG1;
  localparam [ROW_W-1:0] ROWS_BG2 = `KPD_LDPC_ROWS_BG2;

  // Kb codes, as kpd_ldpc_job_lift takes them
  localparam [2:0] KB_22 = 3'd0;
  localparam [2:0] KB_10 = 3'd1;
  localparam [2:0] KB_9 = 3'd2;
  localparam [2:0] KB_8 = 3'd3;
  localparam [2:0] KB_6 = 3'd4;

  // states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_CHECK = 5'd1;
  localparam [4:0] ST_C_DIV = 5'd2;
  localparam [4:0] ST_C_WAIT = 5'd3;
  localparam [4:0] ST_KP_DIV = 5'd4;
  localparam [4:0] ST_KP_WAIT = 5'd5;
  localparam [4:0] ST_LIFT_CMP = 5'd6;
  localparam [4:0] ST_LIFT_PICK = 5'd7;
  localparam [4:0] ST_SIZES = 5'd8;
  localparam [4:0] ST_FILL = 5'd9;
  localparam [4:0] ST_NCB_DIV = 5'd10;
  localparam [4:0] ST_NCB_WAIT = 5'd11;
  localparam [4:0] ST_NCB_CHECK = 5'd12;
  localparam [4:0] ST_Q_DIV = 5'd13;
  localparam [4:0] ST_Q_WAIT = 5'd14;
  localparam [4:0] ST_QC_DIV = 5'd15;
  localparam [4:0] ST_QC_WAIT = 5'd16;
  localparam [4:0] ST_E_MUL = 5'd17;
  localparam [4:0] ST_E_CHECK = 5'd18;
  localparam [4:0] ST_K0_DIV = 5'd19;
  localparam [4:0] ST_K0_WAIT = 5'd20;
  localparam [4:0] ST_K0_SHIFT = 5'd21;
  localparam [4:0] ST_LC = 5'd22;
  localparam [4:0] ST_ROW_POS = 5'd23;
  localparam [4:0] ST_R_DIV = 5'd24;
  localparam [4:0] ST_R_WAIT = 5'd25;
  localparam [4:0] ST_STEP_DIV = 5'd26;
  localparam [4:0] ST_STEP_WAIT = 5'd27;
  localparam [4:0] ST_STARTS = 5'd28;
  localparam [4:0] ST_DONE = 5'd29;

  reg  [                     4:0] state_reg;
  reg  [                     4:0] state_next;
  reg                             error_reg;
  reg                             error_next;
  reg  [              DESC_W-1:0] desc_reg;

  // derived values
  reg  [               TBS_W-1:0] b_reg;
  reg  [                     5:0] nlqm_reg;
  reg  [                     2:0] kb_code_reg;
  reg                             segmented_reg;
  reg  [                 C_W-1:0] c_reg;
  reg  [                 K_W-1:0] kprime_reg;
  reg  [                ZC_W-1:0] zc_reg;
  reg  [               ILS_W-1:0] ils_reg;
  reg  [                 K_W-1:0] k_reg;
  reg  [               NCB_W-1:0] n_reg;
  reg  [                 K_W-1:0] filler_reg;
  reg  [                 K_W-1:0] k_punct_reg;
  reg  [                 K_W-1:0] kp_punct_reg;
  reg  [               NCB_W-1:0] ncb_reg;
  reg  [               NCB_W-1:0] ncbc_reg;
  reg  [                 Q_W-1:0] q_reg;
  reg  [                 Q_W-1:0] qc_reg;
  reg  [                 Q_W-1:0] qc_hi_reg;
  reg  [                 C_W-1:0] rc_reg;
  reg  [                 C_W-1:0] split_reg;
  // E and E/Qm are kept at full width for the E check, which leaves the
  // upper bits of the values handed on at zero
  reg  [                 Q_W-1:0] es_lo_reg;
  reg  [                EW_W-1:0] e_hi_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [                 Q_W-1:0] es_hi_reg;
  reg  [                EW_W-1:0] e_lo_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [               NCB_W-1:0] k0_reg;
  reg  [               NCB_W-1:0] k0p_reg;
  reg  [              WORD_W-1:0] w_reg;
  reg  [              WORD_W-1:0] old_reg;
  reg  [              WORD_W-1:0] lc_reg;
  reg  [            STRIDE_W-1:0] stride_reg;
  reg  [               NCB_W-1:0] pos_reg;
  reg  [               ROW_W-1:0] rows_reg;
  reg  [         JOB_WORDS_W-1:0] job_words_reg;
  reg  [               NCB_W-1:0] step_lo_reg;
  reg  [               NCB_W-1:0] step_hi_reg;
  reg  [               NCB_W-1:0] start_lo_reg;
  reg  [               NCB_W-1:0] start_hi_reg;
  reg  [                     2:0] stream_reg;
  reg  [            STARTS_W-1:0] starts_lo_reg;
  reg  [            STARTS_W-1:0] starts_hi_reg;

  // descriptor fields
  wire [     `KPD_LDPC_TAG_W-1:0] d_tag = desc_reg[`KPD_LDPC_D_TAG];
  wire                            d_bg = desc_reg[`KPD_LDPC_D_BG];
  wire [                     1:0] d_rv = desc_reg[`KPD_LDPC_D_RV];
  wire [                     3:0] d_qm = desc_reg[`KPD_LDPC_D_QM];
  wire [                     2:0] d_nl = desc_reg[`KPD_LDPC_D_NL];
  wire                            d_combine = desc_reg[`KPD_LDPC_D_COMBINE];
  wire                            d_write_back = desc_reg[`KPD_LDPC_D_WRITE_BACK];
  wire [               TBS_W-1:0] d_tbs = desc_reg[`KPD_LDPC_D_TBS];
  wire [                 G_W-1:0] d_g = desc_reg[`KPD_LDPC_D_G];
  wire [               TBS_W-1:0] d_tbs_lbrm = desc_reg[`KPD_LDPC_D_TBS_LBRM];
  // only the low bits of the base are checked here, the issue stage adds it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KPD_LDPC_AXI_ADDR_W-1:0] d_base = desc_reg[`KPD_LDPC_D_BASE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              WORD_W-1:0] d_stored_len = desc_reg[`KPD_LDPC_D_STORED_LEN];

  // divider
  reg                             div_start;
  reg  [          DIVIDEND_W-1:0] div_dividend;
  reg  [           DIVISOR_W-1:0] div_divisor;
  wire                            div_done;
  wire [          DIVIDEND_W-1:0] div_quotient;
  wire [           DIVISOR_W-1:0] div_remainder;
  wire                            div_exact = div_remainder == {DIVISOR_W{1'b0}};

  // lifting size
  wire [                ZC_W-1:0] lift_zc;
  wire [               ILS_W-1:0] lift_ils;

  // step arithmetic
  wire                            tbs_bad;
  wire                            qm_bad;
  wire                            nl_bad;
  wire [               TBS_W-1:0] b_value;
  wire [               TBS_W-1:0] kcb;
  wire [               TBS_W-1:0] bprime;
  wire [                ZC_W+1:0] zc_twice;
  reg  [                 M_W-1:0] rv_factor;
  wire [           NCB_W+M_W-1:0] m_ncb;
  wire [               TBS_W+1:0] lbrm_triple;
  wire [                 NCB_W:0] k0_over;
  wire [               NCB_W-1:0] k0_skip;
  wire [               NCB_W+3:0] ncbc_times16;
  // the low five bits fall away in the division by 32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  EW_W:0] k0p_plus_e;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              WORD_W-1:0] need_len;
  wire [              WORD_W-1:0] span_len;
  wire [          NCB_W+WORD_W:0] full_len;
  wire [               NCB_W-1:0] last_pos;
  wire [                     7:0] last_column;
  wire [                     7:0] rows_raw;
  wire [                 NCB_W:0] step_sum_lo;
  wire [                 NCB_W:0] step_sum_hi;
  wire [                 NCB_W:0] step_hi_sum;
  wire [               NCB_W-1:0] start_lo_next;
  wire [               NCB_W-1:0] start_hi_next;
  wire [               NCB_W-1:0] step_hi_next;
  wire [               NCB_W-1:0] start0;
  wire                            stream_used;

  kpd_ldpc_job_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .dividend (div_dividend),
      .divisor  (div_divisor),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  kpd_ldpc_job_lift u_lift (
      .clk    (clk),
      .rst_n  (rst_n),
      .kb_code(kb_code_reg),
      .kprime (kprime_reg),
      .zc     (lift_zc),
      .ils    (lift_ils)
  );

  // descriptor range checks
  assign tbs_bad  = d_tbs < TBS_MIN || d_tbs > TBS_MAX || d_tbs[2:0] != 3'd0;
  assign qm_bad   = d_qm != 4'd2 && d_qm != 4'd4 && d_qm != 4'd6 && d_qm != 4'd8;
  assign nl_bad   = d_nl == 3'd0 || d_nl > 3'd4;
  assign b_value  = d_tbs + ((d_tbs > TBS_CRC16_MAX) ? 21'd24 : 21'd16);
  assign kcb      = d_bg ? KCB_BG2 : KCB_BG1;

  // segmentation
  assign bprime   = segmented_reg ? b_reg + {8'd0, c_reg, 4'd0} + {9'd0, c_reg, 3'd0} : b_reg;
  assign zc_twice = {1'b0, zc_reg, 1'b0};

  // k0 = floor(m·Ncb / N)·Zc, m by rv and BG
  always @* begin
    case ({
      d_bg, d_rv
    })
      3'b001:  rv_factor = 6'd17;
      3'b010:  rv_factor = 6'd33;
      3'b011:  rv_factor = 6'd56;
      3'b101:  rv_factor = 6'd13;
      3'b110:  rv_factor = 6'd25;
      3'b111:  rv_factor = 6'd43;
      default: rv_factor = 6'd0;
    endcase
  end

  assign m_ncb = rv_factor * ncb_reg;
  assign lbrm_triple = {1'b0, d_tbs_lbrm, 1'b0} + {2'b00, d_tbs_lbrm};

  // k0' takes out the filler bits that lie before k0
  assign k0_over = {1'b0, k0_reg} - {{(NCB_W + 1 - K_W) {1'b0}}, kp_punct_reg};
  assign k0_skip     = k0_over[NCB_W] ? {NCB_W{1'b0}} :
      (k0_over[NCB_W-1:0] > {{(NCB_W - K_W) {1'b0}}, filler_reg}) ?
      {{(NCB_W - K_W) {1'b0}}, filler_reg} : k0_over[NCB_W-1:0];

  assign ncbc_times16 = {ncbc_reg, 4'd0};

  // combined length
  assign k0p_plus_e = {{(EW_W + 1 - NCB_W) {1'b0}}, k0p_reg} + {1'b0, e_hi_reg} + 26'd31;
  assign need_len   = (k0p_plus_e[EW_W:5] > {{(EW_W - 4 - WORD_W) {1'b0}}, w_reg}) ? w_reg :
      k0p_plus_e[5+:WORD_W];
  assign span_len = (need_len > old_reg) ? need_len : old_reg;

  // last compressed index read by the core and its column
  assign full_len = {{(NCB_W + 1) {1'b0}}, lc_reg} << 5;
  assign last_pos    = ((full_len < {{(WORD_W + 1) {1'b0}}, ncbc_reg}) ?
                        full_len[NCB_W-1:0] : ncbc_reg) - 1'b1;
  assign last_column = div_quotient[7:0] + 8'd2;
  assign rows_raw = last_column - (d_bg ? 8'd9 : 8'd21);

  // stream starts, each sum below 2·Ncb'
  assign step_sum_lo = {1'b0, start_lo_reg} + {1'b0, step_lo_reg};
  assign step_sum_hi = {1'b0, start_hi_reg} + {1'b0, step_hi_reg};
  assign step_hi_sum = {1'b0, div_remainder} + ((rc_reg != {C_W{1'b0}}) ? {13'd0, d_nl} : 16'd0);
  assign start_lo_next = (step_sum_lo >= {1'b0, ncbc_reg}) ?
      step_sum_lo[NCB_W-1:0] - ncbc_reg : step_sum_lo[NCB_W-1:0];
  assign start_hi_next = (step_sum_hi >= {1'b0, ncbc_reg}) ?
      step_sum_hi[NCB_W-1:0] - ncbc_reg : step_sum_hi[NCB_W-1:0];
  assign step_hi_next  = (step_hi_sum >= {1'b0, ncbc_reg}) ?
      step_hi_sum[NCB_W-1:0] - ncbc_reg : step_hi_sum[NCB_W-1:0];
  assign start0 = (k0p_reg >= ncbc_reg) ? k0p_reg - ncbc_reg : k0p_reg;
  assign stream_used = {1'b0, stream_reg} < d_qm;

  // divider operands of each step
  always @* begin
    div_start    = 1'b0;
    div_dividend = {DIVIDEND_W{1'b0}};
    div_divisor  = {DIVISOR_W{1'b0}};
    case (state_reg)
      ST_C_DIV: begin
        div_start    = b_reg > kcb;
        div_dividend = {3'd0, b_reg};
        div_divisor  = kcb[DIVISOR_W-1:0] - 15'd24;
      end
      ST_KP_DIV: begin
        div_start    = 1'b1;
        div_dividend = {3'd0, bprime};
        div_divisor  = {6'd0, c_reg};
      end
      ST_NCB_DIV: begin
        div_start    = 1'b1;
        div_dividend = {1'b0, lbrm_triple};
        div_divisor  = {5'd0, c_reg, 1'b0};
      end
      ST_Q_DIV: begin
        div_start    = 1'b1;
        div_dividend = d_g;
        div_divisor  = {9'd0, nlqm_reg};
      end
      ST_QC_DIV: begin
        div_start    = 1'b1;
        div_dividend = q_reg;
        div_divisor  = {6'd0, c_reg};
      end
      ST_K0_DIV: begin
        div_start    = 1'b1;
        div_dividend = {3'd0, m_ncb};
        div_divisor  = n_reg;
      end
      ST_R_DIV: begin
        div_start    = 1'b1;
        div_dividend = {9'd0, pos_reg};
        div_divisor  = {6'd0, zc_reg};
      end
      ST_STEP_DIV: begin
        div_start    = 1'b1;
        div_dividend = es_lo_reg;
        div_divisor  = ncbc_reg;
      end
      default: begin
        div_start = 1'b0;
      end
    endcase
  end

  // step sequence and checks
  always @* begin
    state_next = state_reg;
    error_next = error_reg;
    case (state_reg)
      ST_IDLE: begin
        if (job_valid) begin
          state_next = ST_CHECK;
          error_next = 1'b0;
        end
      end
      ST_CHECK: begin
        if (tbs_bad || qm_bad || nl_bad) begin
          state_next = ST_DONE;
          error_next = 1'b1;
        end else begin
          state_next = ST_C_DIV;
        end
      end
      ST_C_DIV: state_next = (b_reg > kcb) ? ST_C_WAIT : ST_KP_DIV;
      ST_C_WAIT: if (div_done) state_next = ST_KP_DIV;
      ST_KP_DIV: state_next = ST_KP_WAIT;
      ST_KP_WAIT: begin
        if (div_done) begin
          if (!div_exact) begin
            state_next = ST_DONE;
            error_next = 1'b1;
          end else begin
            state_next = ST_LIFT_CMP;
          end
        end
      end
      ST_LIFT_CMP: state_next = ST_LIFT_PICK;
      ST_LIFT_PICK: state_next = ST_SIZES;
      ST_SIZES: state_next = ST_FILL;
      ST_FILL: state_next = (d_tbs_lbrm != {TBS_W{1'b0}}) ? ST_NCB_DIV : ST_NCB_CHECK;
      ST_NCB_DIV: state_next = ST_NCB_WAIT;
      ST_NCB_WAIT: if (div_done) state_next = ST_NCB_CHECK;
      ST_NCB_CHECK: begin
        if (ncb_reg < {{(NCB_W - K_W) {1'b0}}, k_punct_reg}) begin
          state_next = ST_DONE;
          error_next = 1'b1;
        end else begin
          state_next = ST_Q_DIV;
        end
      end
      ST_Q_DIV: state_next = ST_Q_WAIT;
      ST_Q_WAIT: begin
        if (div_done) begin
          if (!div_exact || div_quotient < {{(Q_W - C_W) {1'b0}}, c_reg}) begin
            state_next = ST_DONE;
            error_next = 1'b1;
          end else begin
            state_next = ST_QC_DIV;
          end
        end
      end
      ST_QC_DIV: state_next = ST_QC_WAIT;
      ST_QC_WAIT: if (div_done) state_next = ST_E_MUL;
      ST_E_MUL: state_next = ST_E_CHECK;
      ST_E_CHECK: begin
        if (e_hi_reg > {{(EW_W - NCB_W - 4) {1'b0}}, ncbc_times16} || d_base[8:0] != 9'd0) begin
          state_next = ST_DONE;
          error_next = 1'b1;
        end else begin
          state_next = ST_K0_DIV;
        end
      end
      ST_K0_DIV: state_next = ST_K0_WAIT;
      ST_K0_WAIT: if (div_done) state_next = ST_K0_SHIFT;
      ST_K0_SHIFT: state_next = ST_LC;
      ST_LC: begin
        if (d_combine && d_stored_len > w_reg) begin
          state_next = ST_DONE;
          error_next = 1'b1;
        end else begin
          state_next = ST_ROW_POS;
        end
      end
      ST_ROW_POS: state_next = ST_R_DIV;
      ST_R_DIV: state_next = ST_R_WAIT;
      ST_R_WAIT: if (div_done) state_next = ST_STEP_DIV;
      ST_STEP_DIV: state_next = ST_STEP_WAIT;
      ST_STEP_WAIT: if (div_done) state_next = ST_STARTS;
      ST_STARTS: if (stream_reg == 3'd7) state_next = ST_DONE;
      ST_DONE: if (prm_take) state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      error_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      error_reg <= error_next;
    end
  end

  // popped descriptor
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_reg <= {DESC_W{1'b0}};
    end else if (state_reg == ST_IDLE && job_valid) begin
      desc_reg <= job_desc;
    end
  end

  // segmentation and sizes
  always @(posedge clk) begin
    if (!rst_n) begin
      b_reg         <= {TBS_W{1'b0}};
      nlqm_reg      <= 6'd0;
      kb_code_reg   <= KB_22;
      segmented_reg <= 1'b0;
      c_reg         <= {C_W{1'b0}};
      kprime_reg    <= {K_W{1'b0}};
      zc_reg        <= {ZC_W{1'b0}};
      ils_reg       <= {ILS_W{1'b0}};
      k_reg         <= {K_W{1'b0}};
      n_reg         <= {NCB_W{1'b0}};
    end else begin
      if (state_reg == ST_CHECK) begin
        b_reg    <= b_value;
        nlqm_reg <= d_nl[2:0] * d_qm[3:0];
      end
      if (state_reg == ST_C_DIV) begin
        if (!d_bg) kb_code_reg <= KB_22;
        else if (b_reg > 21'd640) kb_code_reg <= KB_10;
        else if (b_reg > 21'd560) kb_code_reg <= KB_9;
        else if (b_reg > 21'd192) kb_code_reg <= KB_8;
        else kb_code_reg <= KB_6;
        segmented_reg <= b_reg > kcb;
        if (b_reg <= kcb) c_reg <= {{(C_W - 1) {1'b0}}, 1'b1};
      end
      if (state_reg == ST_C_WAIT && div_done) begin
        c_reg <= div_quotient[C_W-1:0] + {{(C_W - 1) {1'b0}}, ~div_exact};
      end
      if (state_reg == ST_KP_WAIT && div_done) kprime_reg <= div_quotient[K_W-1:0];
      if (state_reg == ST_SIZES) begin
        zc_reg  <= lift_zc;
        ils_reg <= lift_ils;
        if (d_bg) begin
          k_reg <= {2'd0, lift_zc, 3'd0} + {4'd0, lift_zc, 1'b0};
          n_reg <= {1'b0, lift_zc, 5'd0} + {2'd0, lift_zc, 4'd0} + {5'd0, lift_zc, 1'b0};
        end else begin
          k_reg <= {1'b0, lift_zc, 4'd0} + {3'd0, lift_zc, 2'd0} + {4'd0, lift_zc, 1'b0};
          n_reg <= {lift_zc, 6'd0} + {5'd0, lift_zc, 1'b0};
        end
      end
    end
  end

  // buffer sizes
  always @(posedge clk) begin
    if (!rst_n) begin
      filler_reg   <= {K_W{1'b0}};
      k_punct_reg  <= {K_W{1'b0}};
      kp_punct_reg <= {K_W{1'b0}};
      ncb_reg      <= {NCB_W{1'b0}};
      ncbc_reg     <= {NCB_W{1'b0}};
    end else begin
      if (state_reg == ST_FILL) begin
        filler_reg   <= k_reg - kprime_reg;
        k_punct_reg  <= k_reg - {{(K_W - ZC_W - 2) {1'b0}}, zc_twice};
        kp_punct_reg <= kprime_reg - {{(K_W - ZC_W - 2) {1'b0}}, zc_twice};
        ncb_reg      <= n_reg;
      end
      if (state_reg == ST_NCB_WAIT && div_done) begin
        if (div_quotient < {{(DIVIDEND_W - NCB_W) {1'b0}}, n_reg}) begin
          ncb_reg <= div_quotient[NCB_W-1:0];
        end
      end
      if (state_reg == ST_NCB_CHECK) ncbc_reg <= ncb_reg - {{(NCB_W - K_W) {1'b0}}, filler_reg};
    end
  end

  // rate matching output sizes
  always @(posedge clk) begin
    if (!rst_n) begin
      q_reg     <= {Q_W{1'b0}};
      qc_reg    <= {Q_W{1'b0}};
      qc_hi_reg <= {Q_W{1'b0}};
      rc_reg    <= {C_W{1'b0}};
      split_reg <= {C_W{1'b0}};
      es_lo_reg <= {Q_W{1'b0}};
      es_hi_reg <= {Q_W{1'b0}};
      e_lo_reg  <= {EW_W{1'b0}};
      e_hi_reg  <= {EW_W{1'b0}};
    end else begin
      if (state_reg == ST_Q_WAIT && div_done) q_reg <= div_quotient;
      if (state_reg == ST_QC_WAIT && div_done) begin
        qc_reg    <= div_quotient;
        qc_hi_reg <= div_quotient + {{(Q_W - 1) {1'b0}}, ~div_exact};
        rc_reg    <= div_remainder[C_W-1:0];
      end
      if (state_reg == ST_E_MUL) begin
        split_reg <= c_reg - rc_reg;
        es_lo_reg <= d_nl * qc_reg;
        es_hi_reg <= d_nl * qc_hi_reg;
        e_lo_reg  <= nlqm_reg * qc_reg;
        e_hi_reg  <= nlqm_reg * qc_hi_reg;
      end
    end
  end

  // starting position, lengths and rows
  always @(posedge clk) begin
    if (!rst_n) begin
      k0_reg        <= {NCB_W{1'b0}};
      k0p_reg       <= {NCB_W{1'b0}};
      w_reg         <= {WORD_W{1'b0}};
      old_reg       <= {WORD_W{1'b0}};
      lc_reg        <= {WORD_W{1'b0}};
      stride_reg    <= {STRIDE_W{1'b0}};
      pos_reg       <= {NCB_W{1'b0}};
      rows_reg      <= {ROW_W{1'b0}};
      job_words_reg <= {JOB_WORDS_W{1'b0}};
    end else begin
      if (state_reg == ST_K0_WAIT && div_done) k0_reg <= div_quotient[M_W-1:0] * zc_reg;
      if (state_reg == ST_K0_SHIFT) begin
        k0p_reg <= k0_reg - k0_skip;
        w_reg   <= ncbc_reg[NCB_W-1:5] + {{(WORD_W - 1) {1'b0}}, ncbc_reg[4:0] != 5'd0};
        old_reg <= d_combine ? d_stored_len : {WORD_W{1'b0}};
      end
      if (state_reg == ST_LC) begin
        lc_reg <= span_len;
        stride_reg <= {1'b0, w_reg[WORD_W-1:4] + {{(WORD_W - 5) {1'b0}}, w_reg[3:0] != 4'd0}, 9'd0};
      end
      if (state_reg == ST_ROW_POS) begin
        pos_reg       <= (last_pos < {{(NCB_W - K_W) {1'b0}}, kp_punct_reg}) ? last_pos :
            last_pos + {{(NCB_W - K_W) {1'b0}}, filler_reg};
        job_words_reg <= d_write_back ? c_reg * lc_reg : {JOB_WORDS_W{1'b0}};
      end
      if (state_reg == ST_R_WAIT && div_done) begin
        if (rows_raw[7] || rows_raw < {2'b00, ROWS_MIN}) rows_reg <= ROWS_MIN;
        else if (d_bg && rows_raw > {2'b00, ROWS_BG2}) rows_reg <= ROWS_BG2;
        else if (!d_bg && rows_raw > {2'b00, ROWS_BG1}) rows_reg <= ROWS_BG1;
        else rows_reg <= rows_raw[ROW_W-1:0];
      end
    end
  end

  // Stream starts shift in from the top, so after eight steps stream 0 sits
  // at bits 14:0. Streams at and above Qm are zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      step_lo_reg   <= {NCB_W{1'b0}};
      step_hi_reg   <= {NCB_W{1'b0}};
      start_lo_reg  <= {NCB_W{1'b0}};
      start_hi_reg  <= {NCB_W{1'b0}};
      stream_reg    <= 3'd0;
      starts_lo_reg <= {STARTS_W{1'b0}};
      starts_hi_reg <= {STARTS_W{1'b0}};
    end else begin
      if (state_reg == ST_STEP_WAIT && div_done) begin
        step_lo_reg  <= div_remainder;
        step_hi_reg  <= step_hi_next;
        start_lo_reg <= start0;
        start_hi_reg <= start0;
        stream_reg   <= 3'd0;
      end
      if (state_reg == ST_STARTS) begin
        starts_lo_reg <= {
          stream_used ? start_lo_reg : {NCB_W{1'b0}}, starts_lo_reg[STARTS_W-1:NCB_W]
        };
        starts_hi_reg <= {
          stream_used ? start_hi_reg : {NCB_W{1'b0}}, starts_hi_reg[STARTS_W-1:NCB_W]
        };
        start_lo_reg <= start_lo_next;
        start_hi_reg <= start_hi_next;
        stream_reg <= stream_reg + 3'd1;
      end
    end
  end

  // outputs
  assign job_ready     = rst_n && state_reg == ST_IDLE;
  assign held_valid    = state_reg != ST_IDLE;
  assign held_tag      = d_tag;
  assign prm_valid     = state_reg == ST_DONE;
  assign prm_desc      = desc_reg;
  assign prm_error     = error_reg;
  assign prm_cbs       = c_reg;
  assign prm_split     = split_reg;
  assign prm_kprime    = kprime_reg;
  assign prm_zc        = zc_reg;
  assign prm_ils       = ils_reg;
  assign prm_filler    = filler_reg;
  assign prm_ncbc      = ncbc_reg;
  assign prm_old_len   = old_reg;
  assign prm_comb_len  = lc_reg;
  assign prm_rows      = rows_reg;
  assign prm_e_lo      = e_lo_reg[E_W-1:0];
  assign prm_e_hi      = e_hi_reg[E_W-1:0];
  assign prm_es_lo     = es_lo_reg[ES_W-1:0];
  assign prm_es_hi     = es_hi_reg[ES_W-1:0];
  assign prm_starts_lo = starts_lo_reg;
  assign prm_starts_hi = starts_hi_reg;
  assign prm_stride    = stride_reg;
  assign prm_job_words = job_words_reg;

endmodule
