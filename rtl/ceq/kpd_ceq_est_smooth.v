// Smoothing and noise samples of the estimator
//
// Every group leaves with H of its own DMRS and of the next one. Both are
// box sums over the masked window, scaled by the constant reciprocal of the
// window size. The noise sample of the group is the squared difference of
// its LS value and the one before it. Stages: sums and differences, then the
// multiplies and squares, then rounding and the antenna sums. The multiplies
// by the reciprocal are split into 6-bit slices and the squares into byte
// products, which the next stage adds, because whole products and the 35-bit
// noise sum do not fit one cycle. The interpolation stage adds the three
// noise sums.
`include "kpd_ceq_defs.vh"

module kpd_ceq_est_smooth #(
    parameter INFO_W = 34,
    parameter NOISE_PART_W = 19
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         win_valid,
    input  wire                                         win_marker,
    input  wire [                           INFO_W-1:0] win_info,
    input  wire [               `KPD_CEQ_PAYLOAD_W-1:0] win_payload,
    input  wire [8*`KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] win_ls,
    input  wire [                                  7:0] win_mask_cur,
    input  wire [                                  7:0] win_mask_next,
    input  wire [                                  2:0] win_count_cur,
    input  wire [                                  2:0] win_count_next,
    input  wire                                         win_first,
    input  wire                                         win_last,
    input  wire                                         win_sample,
    output wire                                         h_valid,
    output wire                                         h_marker,
    output wire [                           INFO_W-1:0] h_info,
    output wire [               `KPD_CEQ_PAYLOAD_W-1:0] h_payload,
    output wire [  `KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] h_cur,
    output wire [  `KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] h_next,
    output wire                                         h_first,
    output wire                                         h_last,
    output wire                                         h_sample,
    output wire [                     NOISE_PART_W-1:0] h_noise_high,
    output wire [                     NOISE_PART_W-1:0] h_noise_cross,
    output wire [                     NOISE_PART_W-1:0] h_noise_low
);

  localparam WINDOW = 8;
  localparam CENTRE = 3;
  localparam PARTS = 2 * `KPD_CEQ_ANTENNAS;
  localparam LS_W = `KPD_CEQ_LS_W;
  localparam SUM_W = `KPD_CEQ_SUM_W;
  localparam RECIP_W = `KPD_CEQ_RECIP_W;
  localparam PROD_W = SUM_W + RECIP_W;
  localparam MAG_W = LS_W;
  localparam BYTE_W = MAG_W / 2;
  localparam LS_ALL_W = `KPD_CEQ_ANTENNAS * `KPD_CEQ_RE_W;
  localparam ROUND_SHIFT = 15;
  localparam ROUND_W = PROD_W - ROUND_SHIFT;
  localparam SLICE_W = 6;
  localparam SLICES = 3;
  localparam RECIP_PAD_W = SLICES * SLICE_W;
  localparam SLICE_PROD_W = SUM_W + SLICE_W + 1;
  localparam SELECT_W = 13;
  localparam signed [PROD_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam FLAGS_W = 1 + 1 + 1 + 1 + INFO_W;

  // R(m) = round(2^15 / m), m = 1 .. 7
  function [RECIP_W-1:0] recip;
    input [2:0] size;
    begin
      case (size)
        3'd1:    recip = 17'd32768;
        3'd2:    recip = 17'd16384;
        3'd3:    recip = 17'd10923;
        3'd4:    recip = 17'd8192;
        3'd5:    recip = 17'd6554;
        3'd6:    recip = 17'd5461;
        3'd7:    recip = 17'd4681;
        default: recip = 17'd0;
      endcase
    end
  endfunction

  function [LS_W-1:0] sat_h;
    input [ROUND_W-1:0] value;
    begin
      if (!value[ROUND_W-1] && value[ROUND_W-2:LS_W-1] != {(ROUND_W - LS_W) {1'b0}})
        sat_h = {1'b0, {(LS_W - 1) {1'b1}}};
      else if (value[ROUND_W-1] && value[ROUND_W-2:LS_W-1] != {(ROUND_W - LS_W) {1'b1}})
        sat_h = {1'b1, {(LS_W - 1) {1'b0}}};
      else sat_h = value[LS_W-1:0];
    end
  endfunction

  // Product of a sum and a 6-bit slice of the reciprocal. We write it out as
  // shifted rows, two levels of carry-save adders and a carry-select sum,
  // because the multiplier that synthesis builds for the shared reciprocal
  // ends in a ripple carry that misses the clock.
  function [SLICE_PROD_W-1:0] slice_product;
    input [SUM_W-1:0] sum;
    input [SLICE_W-1:0] factor;
    reg [SLICE_PROD_W-1:0] row[0:SLICE_W-1];
    reg [SLICE_PROD_W-1:0] first_sum;
    reg [SLICE_PROD_W-1:0] first_carry;
    reg [SLICE_PROD_W-1:0] second_sum;
    reg [SLICE_PROD_W-1:0] second_carry;
    reg [SLICE_PROD_W-1:0] third_sum;
    reg [SLICE_PROD_W-1:0] third_carry;
    reg [SLICE_PROD_W-1:0] row_sum;
    reg [SLICE_PROD_W-1:0] row_carry;
    reg [SELECT_W:0] low;
    reg [SLICE_PROD_W-SELECT_W-1:0] high;
    reg [SLICE_PROD_W-SELECT_W-1:0] high_carry;
    integer k;
    begin
      for (k = 0; k < SLICE_W; k = k + 1) begin
        row[k] = factor[k] ? {{(SLICE_PROD_W - SUM_W) {sum[SUM_W-1]}}, sum} << k :
            {SLICE_PROD_W{1'b0}};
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
      low = {1'b0, row_sum[SELECT_W-1:0]} + {1'b0, row_carry[SELECT_W-1:0]};
      high = row_sum[SLICE_PROD_W-1:SELECT_W] + row_carry[SLICE_PROD_W-1:SELECT_W];
      high_carry = row_sum[SLICE_PROD_W-1:SELECT_W] + row_carry[SLICE_PROD_W-1:SELECT_W] +
          {{(SLICE_PROD_W - SELECT_W - 1) {1'b0}}, 1'b1};
      slice_product = {(low[SELECT_W] ? high_carry : high), low[SELECT_W-1:0]};
    end
  endfunction

  // sign extension of a slice product
  function signed [PROD_W-1:0] widen;
    input signed [SLICE_PROD_W-1:0] value;
    begin
      widen = {{(PROD_W - SLICE_PROD_W) {value[SLICE_PROD_W-1]}}, value};
    end
  endfunction

  // LS value of part p (I, Q of antenna p / 2) at window offset k
  function signed [SUM_W-1:0] window_ls;
    input [WINDOW*LS_ALL_W-1:0] window;
    input integer k;
    input integer p;
    begin
      window_ls = {
        {(SUM_W - LS_W) {window[LS_ALL_W*k+LS_W*p+LS_W-1]}}, window[LS_ALL_W*k+LS_W*p+:LS_W]
      };
    end
  endfunction

  // sums and differences
  reg                                 s2_valid_reg;
  reg        [           FLAGS_W-1:0] s2_flags_reg;
  reg        [`KPD_CEQ_PAYLOAD_W-1:0] s2_payload_reg;
  reg signed [             SUM_W-1:0] s2_sum_cur_reg     [       0:PARTS-1];
  reg signed [             SUM_W-1:0] s2_sum_next_reg    [       0:PARTS-1];
  reg        [             MAG_W-1:0] s2_mag_reg         [       0:PARTS-1];
  reg        [           RECIP_W-1:0] s2_recip_cur_reg;
  reg        [           RECIP_W-1:0] s2_recip_next_reg;
  reg signed [             SUM_W-1:0] term_cur           [      0:WINDOW-1];
  reg signed [             SUM_W-1:0] term_next          [      0:WINDOW-1];
  reg signed [             SUM_W-1:0] sum_cur            [       0:PARTS-1];
  reg signed [             SUM_W-1:0] sum_next           [       0:PARTS-1];
  reg signed [             SUM_W-1:0] rise               [       0:PARTS-1];
  reg signed [             SUM_W-1:0] fall               [       0:PARTS-1];
  reg        [             MAG_W-1:0] mag                [       0:PARTS-1];

  // products and squares
  reg                                 s3_valid_reg;
  reg        [           FLAGS_W-1:0] s3_flags_reg;
  reg        [`KPD_CEQ_PAYLOAD_W-1:0] s3_payload_reg;
  reg signed [      SLICE_PROD_W-1:0] s3_slice_cur_reg   [0:PARTS*SLICES-1];
  reg signed [      SLICE_PROD_W-1:0] s3_slice_next_reg  [0:PARTS*SLICES-1];
  reg        [          2*BYTE_W-1:0] s3_sq_high_reg     [       0:PARTS-1];
  reg        [          2*BYTE_W-1:0] s3_sq_cross_reg    [       0:PARTS-1];
  reg        [          2*BYTE_W-1:0] s3_sq_low_reg      [       0:PARTS-1];
  reg signed [            PROD_W-1:0] prod_cur           [       0:PARTS-1];
  reg signed [            PROD_W-1:0] prod_next          [       0:PARTS-1];

  // rounded estimates and the noise sum
  reg                                 s4_valid_reg;
  reg        [           FLAGS_W-1:0] s4_flags_reg;
  reg        [`KPD_CEQ_PAYLOAD_W-1:0] s4_payload_reg;
  reg        [          LS_ALL_W-1:0] s4_h_cur_reg;
  reg        [          LS_ALL_W-1:0] s4_h_next_reg;
  reg        [      NOISE_PART_W-1:0] s4_noise_high_reg;
  reg        [      NOISE_PART_W-1:0] s4_noise_cross_reg;
  reg        [      NOISE_PART_W-1:0] s4_noise_low_reg;
  reg        [      NOISE_PART_W-1:0] noise_high;
  reg        [      NOISE_PART_W-1:0] noise_cross;
  reg        [      NOISE_PART_W-1:0] noise_low;

  integer                             part;
  integer                             offset;

  // stage 2: masked terms summed as a balanced tree
  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      for (offset = 0; offset < WINDOW; offset = offset + 1) begin
        term_cur[offset] = win_mask_cur[offset] ? window_ls(win_ls, offset, part) : {SUM_W{1'b0}};
        term_next[offset] = win_mask_next[offset] ? window_ls(win_ls, offset, part) : {SUM_W{1'b0}};
      end
      sum_cur[part] = ((term_cur[0] + term_cur[1]) + (term_cur[2] + term_cur[3])) +
          ((term_cur[4] + term_cur[5]) + (term_cur[6] + term_cur[7]));
      sum_next[part] = ((term_next[0] + term_next[1]) + (term_next[2] + term_next[3])) +
          ((term_next[4] + term_next[5]) + (term_next[6] + term_next[7]));

      // The square only needs the magnitude of the difference, which fits
      // 16 bits. Both signs are formed at once to keep a single carry chain.
      rise[part] = window_ls(win_ls, CENTRE, part) - window_ls(win_ls, CENTRE - 1, part);
      fall[part] = window_ls(win_ls, CENTRE - 1, part) - window_ls(win_ls, CENTRE, part);
      mag[part] = rise[part][SUM_W-1] ? fall[part][MAG_W-1:0] : rise[part][MAG_W-1:0];
      if (!win_sample) mag[part] = {MAG_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= win_valid;
    end
  end

  always @(posedge clk) begin
    if (win_valid) begin
      s2_flags_reg      <= {win_marker, win_first, win_last, win_sample, win_info};
      s2_payload_reg    <= win_payload;
      s2_recip_cur_reg  <= recip(win_count_cur);
      s2_recip_next_reg <= recip(win_count_next);
      for (part = 0; part < PARTS; part = part + 1) begin
        s2_sum_cur_reg[part]  <= sum_cur[part];
        s2_sum_next_reg[part] <= sum_next[part];
        s2_mag_reg[part]      <= mag[part];
      end
    end
  end

  // stage 3: slice products
  wire [RECIP_PAD_W-1:0] recip_cur_pad = {{(RECIP_PAD_W - RECIP_W) {1'b0}}, s2_recip_cur_reg};
  wire [RECIP_PAD_W-1:0] recip_next_pad = {{(RECIP_PAD_W - RECIP_W) {1'b0}}, s2_recip_next_reg};
  reg signed [SLICE_PROD_W-1:0] slice_cur[0:PARTS*SLICES-1];
  reg signed [SLICE_PROD_W-1:0] slice_next[0:PARTS*SLICES-1];
  integer slice;

  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        slice_cur[part*SLICES+slice] =
            slice_product(s2_sum_cur_reg[part], recip_cur_pad[SLICE_W*slice+:SLICE_W]);
        slice_next[part*SLICES+slice] =
            slice_product(s2_sum_next_reg[part], recip_next_pad[SLICE_W*slice+:SLICE_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_flags_reg   <= s2_flags_reg;
      s3_payload_reg <= s2_payload_reg;
      for (part = 0; part < PARTS; part = part + 1) begin
        for (slice = 0; slice < SLICES; slice = slice + 1) begin
          s3_slice_cur_reg[part*SLICES+slice]  <= slice_cur[part*SLICES+slice];
          s3_slice_next_reg[part*SLICES+slice] <= slice_next[part*SLICES+slice];
        end
        s3_sq_high_reg[part] <= s2_mag_reg[part][MAG_W-1:BYTE_W] * s2_mag_reg[part][MAG_W-1:BYTE_W];
        s3_sq_cross_reg[part] <= s2_mag_reg[part][MAG_W-1:BYTE_W] * s2_mag_reg[part][BYTE_W-1:0];
        s3_sq_low_reg[part] <= s2_mag_reg[part][BYTE_W-1:0] * s2_mag_reg[part][BYTE_W-1:0];
      end
    end
  end

  // stage 4: whole products with the rounding half, and the noise tree
  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      prod_cur[part]  = ROUND_HALF;
      prod_next[part] = ROUND_HALF;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        prod_cur[part] = prod_cur[part] +
            (widen(s3_slice_cur_reg[part*SLICES+slice]) <<< (SLICE_W * slice));
        prod_next[part] = prod_next[part] +
            (widen(s3_slice_next_reg[part*SLICES+slice]) <<< (SLICE_W * slice));
      end
    end
    noise_high  = {NOISE_PART_W{1'b0}};
    noise_cross = {NOISE_PART_W{1'b0}};
    noise_low   = {NOISE_PART_W{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      noise_high  = noise_high + {{(NOISE_PART_W - 2 * BYTE_W) {1'b0}}, s3_sq_high_reg[part]};
      noise_cross = noise_cross + {{(NOISE_PART_W - 2 * BYTE_W) {1'b0}}, s3_sq_cross_reg[part]};
      noise_low   = noise_low + {{(NOISE_PART_W - 2 * BYTE_W) {1'b0}}, s3_sq_low_reg[part]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_flags_reg <= s3_flags_reg;
      s4_payload_reg <= s3_payload_reg;
      s4_noise_high_reg <= noise_high;
      s4_noise_cross_reg <= noise_cross;
      s4_noise_low_reg <= noise_low;
      for (part = 0; part < PARTS; part = part + 1) begin
        s4_h_cur_reg[LS_W*part+:LS_W]  <= sat_h(prod_cur[part][PROD_W-1:ROUND_SHIFT]);
        s4_h_next_reg[LS_W*part+:LS_W] <= sat_h(prod_next[part][PROD_W-1:ROUND_SHIFT]);
      end
    end
  end

  assign h_valid = s4_valid_reg;
  assign {h_marker, h_first, h_last, h_sample, h_info} = s4_flags_reg;
  assign h_payload = s4_payload_reg;
  assign h_cur = s4_h_cur_reg;
  assign h_next = s4_h_next_reg;
  assign h_noise_high = s4_noise_high_reg;
  assign h_noise_cross = s4_noise_cross_reg;
  assign h_noise_low = s4_noise_low_reg;

endmodule
