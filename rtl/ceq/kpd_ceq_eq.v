// Maximum-ratio combining and LLR scaling of the payload REs of a group
//
// Every group token goes through a fixed seven-stage pipeline and nothing
// stalls. The combining products, the two adder levels, the rounding shift
// by e, the saturation to 16 bits, the product with M and the final rounding
// each take one stage. Each token brings its run's scale along, so a new
// run never changes a token in flight.
// Every product is kept as three slice products, and the next stage adds
// the slices, because a whole product and its carry chain do not fit one
// cycle.
`include "kpd_ceq_defs.vh"

module kpd_ceq_eq (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             est_valid,
    input  wire                             est_marker,
    input  wire                             est_zero_valid,
    input  wire [      `KPD_CEQ_CELL_W-1:0] est_cell,
    input  wire [      `KPD_CEQ_SLOT_W-1:0] est_slot,
    input  wire [       `KPD_CEQ_SYM_W-1:0] est_symbol,
    input  wire [       `KPD_CEQ_PRB_W-1:0] est_prb,
    input  wire [     `KPD_CEQ_GROUP_W-1:0] est_group,
    // The scale comes with every token, so the run start is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                             est_run_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             est_run_end,
    input  wire                             est_adjacent,
    input  wire                             est_tlast,
    input  wire [                      1:0] est_antennas,
    input  wire [    `KPD_CEQ_CREDIT_W-1:0] est_credit,
    input  wire [   `KPD_CEQ_PAYLOAD_W-1:0] est_payload,
    input  wire [   `KPD_CEQ_PAYLOAD_W-1:0] est_channel,
    input  wire [     `KPD_CEQ_SCALE_W-1:0] est_scale_mant,
    input  wire [     `KPD_CEQ_SHIFT_W-1:0] est_scale_shift,
    output wire                             eq_valid,
    output wire                             eq_marker,
    output wire                             eq_zero_valid,
    output wire [      `KPD_CEQ_CELL_W-1:0] eq_cell,
    output wire [      `KPD_CEQ_SLOT_W-1:0] eq_slot,
    output wire [       `KPD_CEQ_SYM_W-1:0] eq_symbol,
    output wire [       `KPD_CEQ_PRB_W-1:0] eq_prb,
    output wire [     `KPD_CEQ_GROUP_W-1:0] eq_group,
    output wire                             eq_run_end,
    output wire                             eq_adjacent,
    output wire                             eq_tlast,
    output wire [    `KPD_CEQ_CREDIT_W-1:0] eq_credit,
    output wire [`KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr,
    output wire [                      2:0] ev_saturated,
    output wire [      `KPD_CEQ_CELL_W-1:0] ev_saturated_cell
);

  localparam LATENCY = 7;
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
  // y and M are cut at bits 6 and 11
  localparam SLICES = 3;
  localparam CUT1 = 6;
  localparam CUT2 = 11;
  localparam SLICE_W = SAMPLE_W + CUT1;
  localparam HALF_W = SLICE_W + 2;
  localparam Z_W = `KPD_CEQ_Z_W;
  // A shift of 36 or more rounds every z to 0, so the shifter stops there.
  localparam SHIFT_LIMIT = 36;
  localparam SHIFT_SPAN = 1 << SHIFT_W;
  localparam SELECT_W = 17;
  localparam ZX_W = Z_W + 2;
  localparam T_W = `KPD_CEQ_ZT_W;
  localparam SCALED_W = T_W + SCALE_W;
  localparam LLR_FULL_W = SCALED_W - 15 + 1;
  localparam ROUND_SHIFT = 15;
  localparam SUM_W = SCALED_W + 1;
  // M is cut into three 6-bit slices for the product t M
  localparam FACTOR_W = 6;
  localparam FACTOR_PAD_W = SLICES * FACTOR_W;
  localparam SCALE_SLICE_W = T_W + FACTOR_W + 1;
  localparam SCALE_SELECT_W = 12;
  localparam LANE_SELECT_W = 11;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam SIDE_W = 3 + CELL_W + `KPD_CEQ_SLOT_W + `KPD_CEQ_SYM_W + `KPD_CEQ_PRB_W +
      `KPD_CEQ_GROUP_W + 2 + `KPD_CEQ_CREDIT_W;
  localparam signed [ZX_W:0] T_HIGH = (1 << (T_W - 1)) - 1;
  localparam signed [ZX_W:0] T_LOW = -(1 << (T_W - 1));
  localparam signed [LLR_FULL_W-1:0] LLR_HIGH = `KPD_CEQ_LLR_MAX;
  localparam signed [LLR_FULL_W-1:0] LLR_LOW = -`KPD_CEQ_LLR_MAX;

  integer                     index;

  // side fields and control per stage, 1 to LATENCY
  reg     [        LATENCY:1] valid_reg;
  reg     [       SIDE_W-1:0] side_reg        [       1:LATENCY];
  reg     [      SCALE_W-1:0] mant_reg        [     1:LATENCY-2];
  reg     [      SHIFT_W-1:0] shift_reg       [             1:3];
  wire    [       SIDE_W-1:0] side_in;
  wire                        marker_out;

  // datapath, slice 0 from the low bits of y
  reg     [      SLICE_W-1:0] prod_ii_reg     [0:SLICES*LANES-1];
  reg     [      SLICE_W-1:0] prod_qq_reg     [0:SLICES*LANES-1];
  reg     [      SLICE_W-1:0] prod_iq_reg     [0:SLICES*LANES-1];
  reg     [      SLICE_W-1:0] prod_qi_reg     [0:SLICES*LANES-1];
  reg     [       HALF_W-1:0] half_low_reg    [0:SLICES*PARTS-1];
  reg     [       HALF_W-1:0] half_high_reg   [0:SLICES*PARTS-1];
  reg     [          Z_W-1:0] z_reg           [       0:PARTS-1];
  reg     [         ZX_W-1:0] shifted_reg     [       0:PARTS-1];
  reg                         round_reg       [       0:PARTS-1];
  reg     [          T_W-1:0] t_reg           [       0:PARTS-1];
  reg     [SCALE_SLICE_W-1:0] scaled_reg      [0:SLICES*PARTS-1];
  reg     [        LLR_W-1:0] llr_reg         [       0:PARTS-1];
  reg     [              2:0] saturated_reg;
  wire                        use_second;
  wire                        use_upper;
  wire    [      SHIFT_W-1:0] shift_clamped;
  reg     [              2:0] saturated_count;
  wire    [        PARTS-1:0] saturated_flag;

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

  // sign extensions of the slice products and the half sums
  function [HALF_W-1:0] widen_slice;
    input [SLICE_W-1:0] value;
    begin
      widen_slice = {{(HALF_W - SLICE_W) {value[SLICE_W-1]}}, value};
    end
  endfunction

  function signed [SUM_W-1:0] widen_scaled;
    input [SCALE_SLICE_W-1:0] value;
    begin
      widen_scaled = {{(SUM_W - SCALE_SLICE_W) {value[SCALE_SLICE_W-1]}}, value};
    end
  endfunction

  function signed [Z_W-1:0] widen_half;
    input [HALF_W-1:0] value;
    begin
      widen_half = {{(Z_W - HALF_W) {value[HALF_W-1]}}, value};
    end
  endfunction

  // Product of a channel value and a 6-bit slice of y, written out like
  // scale_product below. Where top_negative is set, the top factor bit
  // weighs -32, and its row goes in as the complement plus a carry in.
  function [SLICE_W-1:0] lane_product;
    input [SAMPLE_W-1:0] value;
    input [FACTOR_W-1:0] factor;
    input top_negative;
    reg [SLICE_W-1:0] row[0:FACTOR_W-1];
    reg [SLICE_W-1:0] first_sum;
    reg [SLICE_W-1:0] first_carry;
    reg [SLICE_W-1:0] second_sum;
    reg [SLICE_W-1:0] second_carry;
    reg [SLICE_W-1:0] third_sum;
    reg [SLICE_W-1:0] third_carry;
    reg [SLICE_W-1:0] row_sum;
    reg [SLICE_W-1:0] row_carry;
    reg [LANE_SELECT_W:0] low;
    reg [SLICE_W-LANE_SELECT_W-1:0] high;
    reg [SLICE_W-LANE_SELECT_W-1:0] high_carry;
    integer k;
    begin
      for (k = 0; k < FACTOR_W; k = k + 1) begin
        row[k] = factor[k] ? {{(SLICE_W - SAMPLE_W) {value[SAMPLE_W-1]}}, value} << k :
            {SLICE_W{1'b0}};
      end
      if (top_negative && factor[FACTOR_W-1]) row[FACTOR_W-1] = ~row[FACTOR_W-1];
      first_sum = row[0] ^ row[1] ^ row[2];
      first_carry = {
        (row[0][SLICE_W-2:0] & row[1][SLICE_W-2:0]) | (row[0][SLICE_W-2:0] & row[2][SLICE_W-2:0]) |
            (row[1][SLICE_W-2:0] & row[2][SLICE_W-2:0]),
        top_negative & factor[FACTOR_W-1]
      };
      second_sum = row[3] ^ row[4] ^ row[5];
      second_carry = ((row[3] & row[4]) | (row[3] & row[5]) | (row[4] & row[5])) << 1;
      third_sum = first_sum ^ first_carry ^ second_sum;
      third_carry = ((first_sum & first_carry) | (first_sum & second_sum) |
                     (first_carry & second_sum)) << 1;
      row_sum = third_sum ^ third_carry ^ second_carry;
      row_carry = ((third_sum & third_carry) | (third_sum & second_carry) |
                   (third_carry & second_carry)) << 1;
      low = {1'b0, row_sum[LANE_SELECT_W-1:0]} + {1'b0, row_carry[LANE_SELECT_W-1:0]};
      high = row_sum[SLICE_W-1:LANE_SELECT_W] + row_carry[SLICE_W-1:LANE_SELECT_W];
      high_carry = row_sum[SLICE_W-1:LANE_SELECT_W] + row_carry[SLICE_W-1:LANE_SELECT_W] +
          {{(SLICE_W - LANE_SELECT_W - 1) {1'b0}}, 1'b1};
      lane_product = {(low[LANE_SELECT_W] ? high_carry : high), low[LANE_SELECT_W-1:0]};
    end
  endfunction

  // Product of t and a 6-bit slice of M. We write it out as shifted rows,
  // carry-save adders and a carry-select sum, because the multiplier that
  // synthesis builds for the shared M ends in a ripple carry that misses the
  // clock.
  function [SCALE_SLICE_W-1:0] scale_product;
    input [T_W-1:0] value;
    input [FACTOR_W-1:0] factor;
    reg [SCALE_SLICE_W-1:0] row[0:FACTOR_W-1];
    reg [SCALE_SLICE_W-1:0] first_sum;
    reg [SCALE_SLICE_W-1:0] first_carry;
    reg [SCALE_SLICE_W-1:0] second_sum;
    reg [SCALE_SLICE_W-1:0] second_carry;
    reg [SCALE_SLICE_W-1:0] third_sum;
    reg [SCALE_SLICE_W-1:0] third_carry;
    reg [SCALE_SLICE_W-1:0] row_sum;
    reg [SCALE_SLICE_W-1:0] row_carry;
    reg [SCALE_SELECT_W:0] low;
    reg [SCALE_SLICE_W-SCALE_SELECT_W-1:0] high;
    reg [SCALE_SLICE_W-SCALE_SELECT_W-1:0] high_carry;
    integer k;
    begin
      for (k = 0; k < FACTOR_W; k = k + 1) begin
        row[k] = factor[k] ? {{(SCALE_SLICE_W - T_W) {value[T_W-1]}}, value} << k :
            {SCALE_SLICE_W{1'b0}};
      end
      first_sum = row[0] ^ row[1] ^ row[2];
      first_carry = ((row[0] & row[1]) | (row[0] & row[2]) | (row[1] & row[2])) << 1;
      second_sum = row[3] ^ row[4] ^ row[5];
      second_carry = ((row[3] & row[4]) | (row[3] & row[5]) | (row[4] & row[5])) << 1;
      third_sum = first_sum ^ first_carry ^ second_sum;
      third_carry = ((first_sum & first_carry) | (first_sum & second_sum) |
                     (first_carry & second_sum)) << 1;
      row_sum = third_sum ^ third_carry ^ second_carry;
      row_carry = ((third_sum & third_carry) | (third_sum & second_carry) |
                   (third_carry & second_carry)) << 1;
      low = {1'b0, row_sum[SCALE_SELECT_W-1:0]} + {1'b0, row_carry[SCALE_SELECT_W-1:0]};
      high = row_sum[SCALE_SLICE_W-1:SCALE_SELECT_W] + row_carry[SCALE_SLICE_W-1:SCALE_SELECT_W];
      high_carry = row_sum[SCALE_SLICE_W-1:SCALE_SELECT_W] +
          row_carry[SCALE_SLICE_W-1:SCALE_SELECT_W] +
          {{(SCALE_SLICE_W - SCALE_SELECT_W - 1) {1'b0}}, 1'b1};
      scale_product = {(low[SCALE_SELECT_W] ? high_carry : high), low[SCALE_SELECT_W-1:0]};
    end
  endfunction

  // bitwise majority, the carries of a row of full adders
  function [Z_W-2:0] majority;
    input [Z_W-2:0] a;
    input [Z_W-2:0] b;
    input [Z_W-2:0] c;
    begin
      majority = (a & b) | (a & c) | (b & c);
    end
  endfunction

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
    mant_reg[1]  <= est_scale_mant;
    shift_reg[1] <= est_scale_shift;
    for (index = 2; index <= LATENCY; index = index + 1) side_reg[index] <= side_reg[index-1];
    for (index = 2; index <= LATENCY - 2; index = index + 1) mant_reg[index] <= mant_reg[index-1];
    for (index = 2; index <= 3; index = index + 1) shift_reg[index] <= shift_reg[index-1];
  end

  // stage 1: the products of every lane
  assign use_second = (est_antennas != `KPD_CEQ_ANT_1);
  assign use_upper  = est_antennas[1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam ANTENNA = lane / RES;
      wire signed [SAMPLE_W-1:0] y_i = est_payload[lane*RE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] y_q = est_payload[lane*RE_W+SAMPLE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] h_i = est_channel[lane*RE_W+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] h_q = est_channel[lane*RE_W+SAMPLE_W+:SAMPLE_W];
      // The high slice repeats the sign of y in its top two factor bits, so
      // that -32 y15 + 16 y15 gives its weight of -16.
      wire [FACTOR_W-1:0] y_i_low = y_i[CUT1-1:0];
      wire [FACTOR_W-1:0] y_q_low = y_q[CUT1-1:0];
      wire [FACTOR_W-1:0] y_i_middle = {1'b0, y_i[CUT2-1:CUT1]};
      wire [FACTOR_W-1:0] y_q_middle = {1'b0, y_q[CUT2-1:CUT1]};
      wire [FACTOR_W-1:0] y_i_high = {y_i[SAMPLE_W-1], y_i[SAMPLE_W-1:CUT2]};
      wire [FACTOR_W-1:0] y_q_high = {y_q[SAMPLE_W-1], y_q[SAMPLE_W-1:CUT2]};
      wire used;
      integer slice_index;

      if (ANTENNA == 0) begin : g_first
        assign used = 1'b1;
      end else if (ANTENNA == 1) begin : g_second
        assign used = use_second;
      end else begin : g_upper
        assign used = use_upper;
      end

      // Lanes of antennas that the token leaves out load 0. The clear comes
      // after the products, so that the antenna select runs beside the
      // multipliers and stage 2 adds every lane with nothing ahead of its
      // carry chains.
      always @(posedge clk) begin
        prod_ii_reg[SLICES*lane]   <= lane_product(h_i, y_i_low, 1'b0);
        prod_qq_reg[SLICES*lane]   <= lane_product(h_q, y_q_low, 1'b0);
        prod_iq_reg[SLICES*lane]   <= lane_product(h_i, y_q_low, 1'b0);
        prod_qi_reg[SLICES*lane]   <= lane_product(h_q, y_i_low, 1'b0);
        prod_ii_reg[SLICES*lane+1] <= lane_product(h_i, y_i_middle, 1'b0);
        prod_qq_reg[SLICES*lane+1] <= lane_product(h_q, y_q_middle, 1'b0);
        prod_iq_reg[SLICES*lane+1] <= lane_product(h_i, y_q_middle, 1'b0);
        prod_qi_reg[SLICES*lane+1] <= lane_product(h_q, y_i_middle, 1'b0);
        prod_ii_reg[SLICES*lane+2] <= lane_product(h_i, y_i_high, 1'b1);
        prod_qq_reg[SLICES*lane+2] <= lane_product(h_q, y_q_high, 1'b1);
        prod_iq_reg[SLICES*lane+2] <= lane_product(h_i, y_q_high, 1'b1);
        prod_qi_reg[SLICES*lane+2] <= lane_product(h_q, y_i_high, 1'b1);
        if (!used) begin
          for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin
            prod_ii_reg[SLICES*lane+slice_index] <= {SLICE_W{1'b0}};
            prod_qq_reg[SLICES*lane+slice_index] <= {SLICE_W{1'b0}};
            prod_iq_reg[SLICES*lane+slice_index] <= {SLICE_W{1'b0}};
            prod_qi_reg[SLICES*lane+slice_index] <= {SLICE_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // stages 2 to 7 of each RE, real part at 2r and imaginary part at 2r + 1
  assign shift_clamped = (shift_reg[3] > SHIFT_LIMIT) ? SHIFT_LIMIT[SHIFT_W-1:0] : shift_reg[3];

  genvar re;
  generate
    for (re = 0; re < RES; re = re + 1) begin : g_re
      genvar slice;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        wire [HALF_W-1:0] ii[0:ANTENNAS-1];
        wire [HALF_W-1:0] qq[0:ANTENNAS-1];
        wire [HALF_W-1:0] iq[0:ANTENNAS-1];
        wire [HALF_W-1:0] qi[0:ANTENNAS-1];
        genvar ant;
        for (ant = 0; ant < ANTENNAS; ant = ant + 1) begin : g_ant
          localparam INDEX = SLICES * (3 * ant + re) + slice;
          assign ii[ant] = widen_slice(prod_ii_reg[INDEX]);
          assign qq[ant] = widen_slice(prod_qq_reg[INDEX]);
          assign iq[ant] = widen_slice(prod_iq_reg[INDEX]);
          assign qi[ant] = widen_slice(prod_qi_reg[INDEX]);
        end

        // stage 2: antennas 0 and 1, antennas 2 and 3
        always @(posedge clk) begin
          half_low_reg[2*SLICES*re+slice] <= ii[0] + qq[0] + ii[1] + qq[1];
          half_low_reg[2*SLICES*re+SLICES+slice] <= iq[0] - qi[0] + iq[1] - qi[1];
          half_high_reg[2*SLICES*re+slice] <= ii[2] + qq[2] + ii[3] + qq[3];
          half_high_reg[2*SLICES*re+SLICES+slice] <= iq[2] - qi[2] + iq[3] - qi[3];
        end
      end
    end
  endgenerate

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire signed [ZX_W-1:0] z_wide = {{(ZX_W - Z_W) {z_reg[part][Z_W-1]}}, z_reg[part]};
      // The bit below the shift is read from z extended to every shift
      // value, so no read passes its end.
      wire [SHIFT_SPAN-1:0] z_span = {{(SHIFT_SPAN - Z_W) {z_reg[part][Z_W-1]}}, z_reg[part]};
      wire signed [ZX_W:0] t_wide = {shifted_reg[part][ZX_W-1], shifted_reg[part]} +
          {{ZX_W{1'b0}}, round_reg[part]};
      wire signed [T_W-1:0] t = t_reg[part];
      wire [FACTOR_PAD_W-1:0] mant_pad = {{(FACTOR_PAD_W - SCALE_W) {1'b0}}, mant_reg[5]};
      wire signed [SUM_W-1:0] scaled_low = widen_scaled(scaled_reg[SLICES*part]);
      wire signed [SUM_W-1:0] scaled_middle = widen_scaled(scaled_reg[SLICES*part+1]);
      wire signed [SUM_W-1:0] scaled_high = widen_scaled(scaled_reg[SLICES*part+2]);
      // Only the bits from the rounding position up are read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] scaled_sum = (scaled_high <<< (2 * FACTOR_W)) +
          (scaled_middle <<< FACTOR_W) + scaled_low + ROUND_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [LLR_FULL_W-1:0] llr_full = scaled_sum[SUM_W-1:ROUND_SHIFT];

      // stage 3: z from the slice sums, reduced to two rows by carry-save
      // logic and added as a carry-select sum
      wire [Z_W-1:0] z_term0 = widen_half(half_low_reg[SLICES*part]);
      wire [Z_W-1:0] z_term1 = widen_half(half_high_reg[SLICES*part]);
      wire [Z_W-1:0] z_term2 = widen_half(half_low_reg[SLICES*part+1]) << CUT1;
      wire [Z_W-1:0] z_term3 = widen_half(half_high_reg[SLICES*part+1]) << CUT1;
      wire [Z_W-1:0] z_term4 = widen_half(half_low_reg[SLICES*part+2]) << CUT2;
      wire [Z_W-1:0] z_term5 = widen_half(half_high_reg[SLICES*part+2]) << CUT2;
      wire [Z_W-1:0] first_sum = z_term0 ^ z_term1 ^ z_term2;
      wire [Z_W-1:0] first_carry = {
        majority(z_term0[Z_W-2:0], z_term1[Z_W-2:0], z_term2[Z_W-2:0]), 1'b0
      };
      wire [Z_W-1:0] second_sum = z_term3 ^ z_term4 ^ z_term5;
      wire [Z_W-1:0] second_carry = {
        majority(z_term3[Z_W-2:0], z_term4[Z_W-2:0], z_term5[Z_W-2:0]), 1'b0
      };
      wire [Z_W-1:0] third_sum = first_sum ^ first_carry ^ second_sum;
      wire [Z_W-1:0] third_carry = {
        majority(first_sum[Z_W-2:0], first_carry[Z_W-2:0], second_sum[Z_W-2:0]), 1'b0
      };
      wire [Z_W-1:0] row_sum = third_sum ^ third_carry ^ second_carry;
      wire [Z_W-1:0] row_carry = {
        majority(third_sum[Z_W-2:0], third_carry[Z_W-2:0], second_carry[Z_W-2:0]), 1'b0
      };
      wire [SELECT_W:0] z_low = {1'b0, row_sum[SELECT_W-1:0]} + {1'b0, row_carry[SELECT_W-1:0]};
      wire [Z_W-SELECT_W-1:0] z_high = row_sum[Z_W-1:SELECT_W] + row_carry[Z_W-1:SELECT_W];
      wire [Z_W-SELECT_W-1:0] z_high_carry = row_sum[Z_W-1:SELECT_W] + row_carry[Z_W-1:SELECT_W] +
          {{(Z_W - SELECT_W - 1) {1'b0}}, 1'b1};

      always @(posedge clk) begin
        z_reg[part] <= {(z_low[SELECT_W] ? z_high_carry : z_high), z_low[SELECT_W-1:0]};
      end

      // stage 4: z / 2^e rounded half up, as the shift plus the bit below it
      always @(posedge clk) begin
        shifted_reg[part] <= z_wide >>> shift_clamped;
        if (shift_clamped == {SHIFT_W{1'b0}}) round_reg[part] <= 1'b0;
        else round_reg[part] <= z_span[shift_clamped-1'b1];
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

      // stage 6: t M as three slice products
      always @(posedge clk) begin
        scaled_reg[SLICES*part]   <= scale_product(t, mant_pad[0+:FACTOR_W]);
        scaled_reg[SLICES*part+1] <= scale_product(t, mant_pad[FACTOR_W+:FACTOR_W]);
        scaled_reg[SLICES*part+2] <= scale_product(t, mant_pad[2*FACTOR_W+:FACTOR_W]);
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
