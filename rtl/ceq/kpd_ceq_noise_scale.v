// LLR scale of one cell from its noise variance and LLR_SCALE
//
// We normalize sigma2 and X so that both have their leading one at the top,
// which gives the shift e from the leading-zero counts and one compare. The
// mantissa is then the 16-bit quotient of the normalized X over the
// normalized sigma2, which a radix-4 divider forms in eight cycles. A result
// is ready ten cycles after start. Abort drops the scale in progress, and
// early says that more than four divider steps are left.
`include "kpd_ceq_defs.vh"

module kpd_ceq_noise_scale (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire                        abort,
    input  wire [`KPD_CEQ_SIGMA_W-1:0] sigma2,
    input  wire [`KPD_CEQ_SCALE_W-1:0] llr_scale,
    output wire                        busy,
    output wire                        early,
    output wire                        done,
    output wire [`KPD_CEQ_SCALE_W-1:0] scale_mant,
    output wire [`KPD_CEQ_SHIFT_W-1:0] scale_shift
);

  localparam SIGMA_W = `KPD_CEQ_SIGMA_W;
  localparam SCALE_W = `KPD_CEQ_SCALE_W;
  localparam SHIFT_W = `KPD_CEQ_SHIFT_W;
  localparam LZ_S_W = 5;
  localparam LZ_X_W = 4;
  localparam EXP_W = 7;
  // e = bitlen(sigma2) + 8 - bitlen(X) + c = 24 - lz(sigma2) + lz(X) + c
  localparam [EXP_W-1:0] EXP_BASE = 7'd24;
  // steps left above which a scale in progress is worth restarting
  localparam [5:0] NEAR_STEPS = 6'd4;

  // normalize
  reg     [SIGMA_W-1:0] sigma_norm;
  reg     [ LZ_S_W-1:0] sigma_lz;
  reg     [SCALE_W-1:0] scale_norm;
  reg     [ LZ_X_W-1:0] scale_lz;

  reg                   norm_valid_reg;
  reg     [SIGMA_W-1:0] sigma_norm_reg;
  reg     [SCALE_W-1:0] scale_norm_reg;
  reg     [ LZ_S_W-1:0] sigma_lz_reg;
  reg     [ LZ_X_W-1:0] scale_lz_reg;
  reg                   zero_reg;

  // shift and divider start
  wire                  below;
  wire    [  EXP_W-1:0] exponent;
  wire    [SIGMA_W-1:0] dividend_high;
  reg     [  EXP_W-1:0] exponent_reg;
  reg                   zero_div_reg;
  wire                  div_busy;
  wire    [        5:0] div_steps;
  wire                  div_done;
  wire    [SCALE_W-1:0] quotient;

  // The leading zeros are counted from zero tests on fixed slices of sigma2,
  // each picked by the count bits above it, so that the count does not wait
  // for the shifts.
  reg     [        3:0] zero_byte;
  reg     [        7:0] zero_nibble;
  reg     [       15:0] zero_pair;
  integer               slice;

  always @(*) begin
    for (slice = 0; slice < 4; slice = slice + 1) zero_byte[slice] = ~|sigma2[8*slice+:8];
    for (slice = 0; slice < 8; slice = slice + 1) zero_nibble[slice] = ~|sigma2[4*slice+:4];
    for (slice = 0; slice < 16; slice = slice + 1) zero_pair[slice] = ~|sigma2[2*slice+:2];

    sigma_lz[4] = ~|sigma2[31:16];
    sigma_lz[3] = zero_byte[{~sigma_lz[4], 1'b1}];
    sigma_lz[2] = zero_nibble[{~sigma_lz[4], ~sigma_lz[3], 1'b1}];
    sigma_lz[1] = zero_pair[{~sigma_lz[4], ~sigma_lz[3], ~sigma_lz[2], 1'b1}];
    sigma_lz[0] = ~sigma2[{~sigma_lz[4], ~sigma_lz[3], ~sigma_lz[2], ~sigma_lz[1], 1'b1}];

    sigma_norm  = sigma2;
    if (sigma_lz[4]) sigma_norm = {sigma_norm[15:0], 16'd0};
    if (sigma_lz[3]) sigma_norm = {sigma_norm[23:0], 8'd0};
    if (sigma_lz[2]) sigma_norm = {sigma_norm[27:0], 4'd0};
    if (sigma_lz[1]) sigma_norm = {sigma_norm[29:0], 2'd0};
    if (sigma_lz[0]) sigma_norm = {sigma_norm[30:0], 1'b0};
  end

  always @(*) begin
    scale_norm = llr_scale;
    scale_lz   = {LZ_X_W{1'b0}};
    if (scale_norm[15:8] == 8'd0) begin
      scale_norm = {scale_norm[7:0], 8'd0};
      scale_lz   = scale_lz | 4'd8;
    end
    if (scale_norm[15:12] == 4'd0) begin
      scale_norm = {scale_norm[11:0], 4'd0};
      scale_lz   = scale_lz | 4'd4;
    end
    if (scale_norm[15:14] == 2'd0) begin
      scale_norm = {scale_norm[13:0], 2'd0};
      scale_lz   = scale_lz | 4'd2;
    end
    if (!scale_norm[15]) begin
      scale_norm = {scale_norm[14:0], 1'b0};
      scale_lz   = scale_lz | 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= start & ~abort;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      sigma_norm_reg <= sigma_norm;
      scale_norm_reg <= scale_norm;
      sigma_lz_reg   <= sigma_lz;
      scale_lz_reg   <= scale_lz;
      zero_reg       <= (sigma2 == {SIGMA_W{1'b0}}) | (llr_scale == {SCALE_W{1'b0}});
    end
  end

  // One more shift when X normalized stays below sigma2 normalized. The
  // first remainder is then X at bit 16 instead of bit 15, and it is below
  // sigma2 in both cases.
  assign below = {scale_norm_reg, 16'd0} < sigma_norm_reg;
  assign exponent = EXP_BASE + {3'd0, scale_lz_reg} - {2'd0, sigma_lz_reg} + {6'd0, below};
  assign dividend_high = below ? {scale_norm_reg, 16'd0} : {1'b0, scale_norm_reg, 15'd0};

  always @(posedge clk) begin
    if (norm_valid_reg) begin
      exponent_reg <= exponent;
      zero_div_reg <= zero_reg;
    end
  end

  kpd_ceq_noise_div #(
      .DIVISOR_W (SIGMA_W),
      .QUOTIENT_W(SCALE_W),
      .DIGIT_W   (2)
  ) u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (norm_valid_reg & ~abort),
      .abort        (abort),
      .dividend_high(dividend_high),
      .dividend_low ({SCALE_W{1'b0}}),
      .divisor      (sigma_norm_reg),
      .busy         (div_busy),
      .steps_left   (div_steps),
      .done         (div_done),
      .quotient     (quotient)
  );

  // A negative exponent means Q(0) is at least 2^16, so M saturates at e = 0.
  assign busy = norm_valid_reg | div_busy;
  assign early = norm_valid_reg | (div_busy & (div_steps > NEAR_STEPS));
  assign done = div_done;
  assign scale_mant = zero_div_reg ? {SCALE_W{1'b0}} :
      exponent_reg[EXP_W-1] ? {SCALE_W{1'b1}} : quotient;
  assign scale_shift = (zero_div_reg | exponent_reg[EXP_W-1]) ? {SHIFT_W{1'b0}} :
      exponent_reg[SHIFT_W-1:0];

endmodule
