// Maximum-ratio combining and LLR scaling of the payload REs of a group
//
// Every group token goes through a fixed seven-stage pipeline and nothing
// stalls. The combining products, the two adder levels, the rounding shift
// by e, the saturation to 16 bits, the product with M and the final rounding
// each take one stage. The scale of a run is taken at its first token and
// travels with each token, so a new run never changes a token in flight.
`include "kpd_ceq_defs.vh"

module kpd_ceq_eq (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       est_valid,
    input  wire                                       est_marker,
    input  wire                                       est_zero_valid,
    input  wire [                `KPD_CEQ_CELL_W-1:0] est_cell,
    input  wire [                `KPD_CEQ_SLOT_W-1:0] est_slot,
    input  wire [                 `KPD_CEQ_SYM_W-1:0] est_symbol,
    input  wire [                 `KPD_CEQ_PRB_W-1:0] est_prb,
    input  wire [               `KPD_CEQ_GROUP_W-1:0] est_group,
    input  wire                                       est_run_start,
    input  wire                                       est_run_end,
    input  wire                                       est_adjacent,
    input  wire                                       est_tlast,
    input  wire [                                1:0] est_antennas,
    input  wire [              `KPD_CEQ_CREDIT_W-1:0] est_credit,
    input  wire [             `KPD_CEQ_PAYLOAD_W-1:0] est_payload,
    input  wire [             `KPD_CEQ_PAYLOAD_W-1:0] est_channel,
    input  wire [`KPD_CEQ_CELLS*`KPD_CEQ_SCALE_W-1:0] scale_mant,
    input  wire [`KPD_CEQ_CELLS*`KPD_CEQ_SHIFT_W-1:0] scale_shift,
    output wire                                       eq_valid,
    output wire                                       eq_marker,
    output wire                                       eq_zero_valid,
    output wire [                `KPD_CEQ_CELL_W-1:0] eq_cell,
    output wire [                `KPD_CEQ_SLOT_W-1:0] eq_slot,
    output wire [                 `KPD_CEQ_SYM_W-1:0] eq_symbol,
    output wire [                 `KPD_CEQ_PRB_W-1:0] eq_prb,
    output wire [               `KPD_CEQ_GROUP_W-1:0] eq_group,
    output wire                                       eq_run_end,
    output wire                                       eq_adjacent,
    output wire                                       eq_tlast,
    output wire [              `KPD_CEQ_CREDIT_W-1:0] eq_credit,
    output wire [          `KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr,
    output wire [                                2:0] ev_saturated,
    output wire [                `KPD_CEQ_CELL_W-1:0] ev_saturated_cell
);

  localparam LATENCY = 7;
  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CELL_W = `KPD_CEQ_CELL_W;
  localparam SAMPLE_W = `KPD_CEQ_SAMPLE_W;
  localparam RE_W = `KPD_CEQ_RE_W;
  localparam RES = `KPD_CEQ_PAYLOAD_RES;
  localparam ANTENNAS = `KPD_CEQ_ANTENNAS;
  localparam LANES = RES * ANTENNAS;
  localparam PARTS = 2 * RES;
  localparam SCALE_W = `KPD_CEQ_SCALE_W;
  localparam SHIFT_W = `KPD_CEQ_SHIFT_W;
  localparam LLR_W = `KPD_CEQ_LLR_W;
  localparam PROD_W = 2 * SAMPLE_W;
  localparam HALF_W = PROD_W + 2;
  localparam Z_W = `KPD_CEQ_Z_W;
  // A shift of 36 or more rounds every z to 0, so the shifter stops there.
  localparam SHIFT_LIMIT = 36;
  localparam ZX_W = Z_W + 2;
  localparam T_W = `KPD_CEQ_ZT_W;
  localparam SCALED_W = T_W + SCALE_W;
  localparam LLR_FULL_W = SCALED_W - 15 + 1;
  localparam SIDE_W = 3 + CELL_W + `KPD_CEQ_SLOT_W + `KPD_CEQ_SYM_W + `KPD_CEQ_PRB_W +
      `KPD_CEQ_GROUP_W + 2 + `KPD_CEQ_CREDIT_W;
  localparam signed [ZX_W:0] T_HIGH = (1 << (T_W - 1)) - 1;
  localparam signed [ZX_W:0] T_LOW = -(1 << (T_W - 1));
  localparam signed [LLR_FULL_W-1:0] LLR_HIGH = `KPD_CEQ_LLR_MAX;
  localparam signed [LLR_FULL_W-1:0] LLR_LOW = -`KPD_CEQ_LLR_MAX;

  // run scale
  reg     [ SCALE_W-1:0] run_mant_reg;
  reg     [ SHIFT_W-1:0] run_shift_reg;
  reg     [ SCALE_W-1:0] token_mant;
  reg     [ SHIFT_W-1:0] token_shift;
  integer                index;

  // side fields and control per stage, 1 to LATENCY
  reg     [   LATENCY:1] valid_reg;
  reg     [  SIDE_W-1:0] side_reg        [  1:LATENCY];
  reg     [ SCALE_W-1:0] mant_reg        [1:LATENCY-2];
  reg     [ SHIFT_W-1:0] shift_reg       [        1:3];
  reg     [         1:0] antennas_reg;
  wire    [  SIDE_W-1:0] side_in;
  wire                   marker_out;

  // datapath
  reg     [  PROD_W-1:0] prod_ii_reg     [  0:LANES-1];
  reg     [  PROD_W-1:0] prod_qq_reg     [  0:LANES-1];
  reg     [  PROD_W-1:0] prod_iq_reg     [  0:LANES-1];
  reg     [  PROD_W-1:0] prod_qi_reg     [  0:LANES-1];
  reg     [  HALF_W-1:0] half_low_reg    [  0:PARTS-1];
  reg     [  HALF_W-1:0] half_high_reg   [  0:PARTS-1];
  reg     [     Z_W-1:0] z_reg           [  0:PARTS-1];
  reg     [    ZX_W-1:0] shifted_reg     [  0:PARTS-1];
  reg                    round_reg       [  0:PARTS-1];
  reg     [     T_W-1:0] t_reg           [  0:PARTS-1];
  reg     [SCALED_W-1:0] scaled_reg      [  0:PARTS-1];
  reg     [   LLR_W-1:0] llr_reg         [  0:PARTS-1];
  reg     [         2:0] saturated_reg;
  wire                   use_second;
  wire                   use_upper;
  wire    [ SHIFT_W-1:0] shift_clamped;
  reg     [         2:0] saturated_count;
  wire    [   PARTS-1:0] saturated_flag;

  assign side_in = {
    est_marker,
    est_zero_valid,
    est_run_end,
    est_cell,
    est_slot,
    est_symbol,
    est_prb,
    est_group,
    est_adjacent,
    est_tlast,
    est_credit
  };

  // scale of the run, taken at its first token
  always @(*) begin
    token_mant  = run_mant_reg;
    token_shift = run_shift_reg;
    if (est_run_start) begin
      for (index = 0; index < CELLS; index = index + 1) begin
        if (est_cell == index[CELL_W-1:0]) begin
          token_mant  = scale_mant[index*SCALE_W+:SCALE_W];
          token_shift = scale_shift[index*SHIFT_W+:SHIFT_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_mant_reg  <= {SCALE_W{1'b0}};
      run_shift_reg <= {SHIFT_W{1'b0}};
    end else if (est_valid & est_run_start) begin
      run_mant_reg  <= token_mant;
      run_shift_reg <= token_shift;
    end
  end

  // side fields and the scale along the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], est_valid};
    end
  end

  always @(posedge clk) begin
    side_reg[1]  <= side_in;
    mant_reg[1]  <= token_mant;
    shift_reg[1] <= token_shift;
    antennas_reg <= est_antennas;
    for (index = 2; index <= LATENCY; index = index + 1) side_reg[index] <= side_reg[index-1];
    for (index = 2; index <= LATENCY - 2; index = index + 1) mant_reg[index] <= mant_reg[index-1];
    for (index = 2; index <= 3; index = index + 1) shift_reg[index] <= shift_reg[index-1];
  end

  // stage 1: the products of every lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [SAMPLE_W-1:0] y_i = est_payload[lane*RE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] y_q = est_payload[lane*RE_W+SAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] h_i = est_channel[lane*RE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] h_q = est_channel[lane*RE_W+SAMPLE_W+:SAMPLE_W];

      always @(posedge clk) begin
        prod_ii_reg[lane] <= h_i * y_i;
        prod_qq_reg[lane] <= h_q * y_q;
        prod_iq_reg[lane] <= h_i * y_q;
        prod_qi_reg[lane] <= h_q * y_i;
      end
    end
  endgenerate

  // stages 2 to 7 of each RE, real part at 2r and imaginary part at 2r + 1
  assign use_second = (antennas_reg != `KPD_CEQ_ANT_1);
  assign use_upper = antennas_reg[1];
  assign shift_clamped = (shift_reg[3] > SHIFT_LIMIT) ? SHIFT_LIMIT[SHIFT_W-1:0] : shift_reg[3];

  genvar re;
  generate
    for (re = 0; re < RES; re = re + 1) begin : g_re
      wire signed [HALF_W-1:0] real_term[0:ANTENNAS-1];
      wire signed [HALF_W-1:0] imag_term[0:ANTENNAS-1];
      genvar ant;
      for (ant = 0; ant < ANTENNAS; ant = ant + 1) begin : g_ant
        wire [HALF_W-1:0] ii = {{2{prod_ii_reg[3*ant+re][PROD_W-1]}}, prod_ii_reg[3*ant+re]};
        wire [HALF_W-1:0] qq = {{2{prod_qq_reg[3*ant+re][PROD_W-1]}}, prod_qq_reg[3*ant+re]};
        wire [HALF_W-1:0] iq = {{2{prod_iq_reg[3*ant+re][PROD_W-1]}}, prod_iq_reg[3*ant+re]};
        wire [HALF_W-1:0] qi = {{2{prod_qi_reg[3*ant+re][PROD_W-1]}}, prod_qi_reg[3*ant+re]};

        assign real_term[ant] = ii + qq;
        assign imag_term[ant] = iq - qi;
      end

      // stage 2: antennas 0 and 1, antennas 2 and 3
      always @(posedge clk) begin
        half_low_reg[2*re] <= real_term[0] + (use_second ? real_term[1] : {HALF_W{1'b0}});
        half_low_reg[2*re+1] <= imag_term[0] + (use_second ? imag_term[1] : {HALF_W{1'b0}});
        half_high_reg[2*re] <= use_upper ? real_term[2] + real_term[3] : {HALF_W{1'b0}};
        half_high_reg[2*re+1] <= use_upper ? imag_term[2] + imag_term[3] : {HALF_W{1'b0}};
      end
    end
  endgenerate

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire signed [ZX_W-1:0] z_wide = {{(ZX_W - Z_W) {z_reg[part][Z_W-1]}}, z_reg[part]};
      wire signed [ZX_W:0] t_wide = {shifted_reg[part][ZX_W-1], shifted_reg[part]} +
          {{ZX_W{1'b0}}, round_reg[part]};
      // t M lies within 32 bits, so the top bit of the product is not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SCALED_W:0] scaled = $signed(t_reg[part]) * $signed({1'b0, mant_reg[5]});
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [LLR_FULL_W-1:0] llr_full = {
        scaled_reg[part][SCALED_W-1], scaled_reg[part][SCALED_W-1:15]
      } + {{(LLR_FULL_W - 1) {1'b0}}, scaled_reg[part][14]};

      // stage 3: z
      always @(posedge clk) begin
        z_reg[part] <= $signed(half_low_reg[part]) + $signed(half_high_reg[part]);
      end

      // stage 4: z / 2^e rounded half up, as the shift plus the bit below it
      always @(posedge clk) begin
        shifted_reg[part] <= z_wide >>> shift_clamped;
        if (shift_clamped == {SHIFT_W{1'b0}}) round_reg[part] <= 1'b0;
        else round_reg[part] <= z_wide[shift_clamped-1'b1];
      end

      // stage 5: saturate to 16 bits
      always @(posedge clk) begin
        if (t_wide > T_HIGH) begin
          t_reg[part] <= T_HIGH[T_W-1:0];
        end else if (t_wide < T_LOW) begin
          t_reg[part] <= T_LOW[T_W-1:0];
        end else begin
          t_reg[part] <= t_wide[T_W-1:0];
        end
      end

      // stage 6: t M
      always @(posedge clk) begin
        scaled_reg[part] <= scaled[SCALED_W-1:0];
      end

      // stage 7: round by 2^15 and saturate to -31..31
      assign saturated_flag[part] = (llr_full > LLR_HIGH) | (llr_full < LLR_LOW);

      always @(posedge clk) begin
        if (llr_full > LLR_HIGH) llr_reg[part] <= LLR_HIGH[LLR_W-1:0];
        else if (llr_full < LLR_LOW) llr_reg[part] <= LLR_LOW[LLR_W-1:0];
        else llr_reg[part] <= llr_full[LLR_W-1:0];
      end

      assign eq_llr[part*LLR_W+:LLR_W] = marker_out ? {LLR_W{1'b0}} : llr_reg[part];
    end
  endgenerate

  // saturated LLRs of a token
  always @(*) begin
    saturated_count = 3'd0;
    for (index = 0; index < PARTS; index = index + 1) begin
      saturated_count = saturated_count + {2'd0, saturated_flag[index]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      saturated_reg <= 3'd0;
    end else if (valid_reg[LATENCY-1] & ~side_reg[LATENCY-1][SIDE_W-1]) begin
      saturated_reg <= saturated_count;
    end else begin
      saturated_reg <= 3'd0;
    end
  end

  // outputs
  assign eq_valid = valid_reg[LATENCY];
  assign {
    eq_marker,
    eq_zero_valid,
    eq_run_end,
    eq_cell,
    eq_slot,
    eq_symbol,
    eq_prb,
    eq_group,
    eq_adjacent,
    eq_tlast,
    eq_credit
  } = side_reg[LATENCY];
  assign marker_out = eq_marker;
  assign ev_saturated = saturated_reg;
  assign ev_saturated_cell = eq_cell;

endmodule
