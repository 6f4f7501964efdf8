// Smoothing and noise samples of the estimator
//
// Every group leaves with H of its own DMRS and of the next one. Both are
// box sums over the masked window, scaled by the constant reciprocal of the
// window size. The noise sample of the group is the squared difference of
// its LS value and the one before it. Stages: sums and differences, then the
// multiplies and squares, then rounding and the antenna sum.
`include "kpd_ceq_defs.vh"

module kpd_ceq_est_smooth #(
    parameter INFO_W = 34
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
    output wire [              `KPD_CEQ_GROUP_SQ_W-1:0] h_noise
);

  localparam WINDOW = 8;
  localparam CENTRE = 3;
  localparam PARTS = 2 * `KPD_CEQ_ANTENNAS;
  localparam LS_W = `KPD_CEQ_LS_W;
  localparam SUM_W = `KPD_CEQ_SUM_W;
  localparam RECIP_W = `KPD_CEQ_RECIP_W;
  localparam PROD_W = SUM_W + RECIP_W;
  localparam DIFF_W = LS_W + 1;
  localparam SQ_W = 2 * DIFF_W;
  localparam SAMPLE_SQ_W = `KPD_CEQ_SAMPLE_SQ_W;
  localparam NOISE_W = `KPD_CEQ_GROUP_SQ_W;
  localparam LS_ALL_W = `KPD_CEQ_ANTENNAS * `KPD_CEQ_RE_W;
  localparam ROUND_SHIFT = 15;
  localparam ROUND_W = PROD_W - ROUND_SHIFT;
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
  reg signed [             SUM_W-1:0] s2_sum_cur_reg    [0:PARTS-1];
  reg signed [             SUM_W-1:0] s2_sum_next_reg   [0:PARTS-1];
  reg signed [            DIFF_W-1:0] s2_diff_reg       [0:PARTS-1];
  reg        [           RECIP_W-1:0] s2_recip_cur_reg;
  reg        [           RECIP_W-1:0] s2_recip_next_reg;
  reg signed [             SUM_W-1:0] sum_cur           [0:PARTS-1];
  reg signed [             SUM_W-1:0] sum_next          [0:PARTS-1];
  reg signed [             SUM_W-1:0] diff              [0:PARTS-1];

  // products and squares
  reg                                 s3_valid_reg;
  reg        [           FLAGS_W-1:0] s3_flags_reg;
  reg        [`KPD_CEQ_PAYLOAD_W-1:0] s3_payload_reg;
  reg signed [            PROD_W-1:0] s3_prod_cur_reg   [0:PARTS-1];
  reg signed [            PROD_W-1:0] s3_prod_next_reg  [0:PARTS-1];
  reg signed [              SQ_W-1:0] s3_square_reg     [0:PARTS-1];

  // rounded estimates and the noise sum
  reg                                 s4_valid_reg;
  reg        [           FLAGS_W-1:0] s4_flags_reg;
  reg        [`KPD_CEQ_PAYLOAD_W-1:0] s4_payload_reg;
  reg        [          LS_ALL_W-1:0] s4_h_cur_reg;
  reg        [          LS_ALL_W-1:0] s4_h_next_reg;
  reg        [           NOISE_W-1:0] s4_noise_reg;
  reg        [           NOISE_W-1:0] noise_sum;

  integer                             part;
  integer                             offset;

  // stage 2
  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      sum_cur[part]  = {SUM_W{1'b0}};
      sum_next[part] = {SUM_W{1'b0}};
      for (offset = 0; offset < WINDOW; offset = offset + 1) begin
        if (win_mask_cur[offset]) sum_cur[part] = sum_cur[part] + window_ls(win_ls, offset, part);
        if (win_mask_next[offset])
          sum_next[part] = sum_next[part] + window_ls(win_ls, offset, part);
      end
      diff[part] = window_ls(win_ls, CENTRE, part) - window_ls(win_ls, CENTRE - 1, part);
      if (!win_sample) diff[part] = {SUM_W{1'b0}};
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
        s2_diff_reg[part]     <= diff[part][DIFF_W-1:0];
      end
    end
  end

  // stage 3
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
        s3_prod_cur_reg[part]  <= s2_sum_cur_reg[part] * $signed({1'b0, s2_recip_cur_reg});
        s3_prod_next_reg[part] <= s2_sum_next_reg[part] * $signed({1'b0, s2_recip_next_reg});
        s3_square_reg[part]    <= s2_diff_reg[part] * s2_diff_reg[part];
      end
    end
  end

  // stage 4
  always @* begin
    noise_sum = {NOISE_W{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      noise_sum = noise_sum + {{(NOISE_W - SAMPLE_SQ_W) {1'b0}}, s3_square_reg[part][SAMPLE_SQ_W-1:0]};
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
      s4_flags_reg   <= s3_flags_reg;
      s4_payload_reg <= s3_payload_reg;
      s4_noise_reg   <= noise_sum;
      for (part = 0; part < PARTS; part = part + 1) begin
        s4_h_cur_reg[LS_W*part+:LS_W] <= sat_h(
            s3_prod_cur_reg[part][PROD_W-1:ROUND_SHIFT] +
                  {{(ROUND_W - 1) {1'b0}}, s3_prod_cur_reg[part][ROUND_SHIFT-1]}
        );
        s4_h_next_reg[LS_W*part+:LS_W] <= sat_h(
            s3_prod_next_reg[part][PROD_W-1:ROUND_SHIFT] +
                  {{(ROUND_W - 1) {1'b0}}, s3_prod_next_reg[part][ROUND_SHIFT-1]}
        );
      end
    end
  end

  assign h_valid = s4_valid_reg;
  assign {h_marker, h_first, h_last, h_sample, h_info} = s4_flags_reg;
  assign h_payload = s4_payload_reg;
  assign h_cur = s4_h_cur_reg;
  assign h_next = s4_h_next_reg;
  assign h_noise = s4_noise_reg;

endmodule
