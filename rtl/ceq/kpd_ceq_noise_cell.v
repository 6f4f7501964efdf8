// Noise tracker of one cell: sample sums, variance update and LLR scale
//
// We add the noise samples into a split accumulator and, at a close, hand
// the sums to a radix-16 divider and a short update pipeline that writes
// sigma2 thirteen cycles after the close. A copy takes effect on sigma2 in
// the cycle after it arrives. Every applied request is owed a scale
// recompute, and one recompute answers all requests applied before it
// started, so answers never pile up behind each other.
`include "kpd_ceq_defs.vh"

module kpd_ceq_noise_cell (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           sample_valid,
    input  wire [`KPD_CEQ_GROUP_SQ_W-1:0] sample_sum,
    input  wire [                    2:0] sample_count,
    input  wire                           close,
    input  wire [   `KPD_CEQ_ALPHA_W-1:0] close_alpha,
    input  wire                           take,
    input  wire                           take_enable,
    input  wire [   `KPD_CEQ_SIGMA_W-1:0] noise_init,
    input  wire [   `KPD_CEQ_SIGMA_W-1:0] floor_value,
    input  wire [   `KPD_CEQ_SCALE_W-1:0] llr_scale,
    output wire                           update_done,
    output wire [   `KPD_CEQ_SIGMA_W-1:0] sigma2,
    output wire [   `KPD_CEQ_SCALE_W-1:0] scale_mant,
    output wire [   `KPD_CEQ_SHIFT_W-1:0] scale_shift,
    output wire                           ev_floor
);

  localparam SIGMA_W = `KPD_CEQ_SIGMA_W;
  localparam SCALE_W = `KPD_CEQ_SCALE_W;
  localparam SHIFT_W = `KPD_CEQ_SHIFT_W;
  localparam ALPHA_W = `KPD_CEQ_ALPHA_W;
  localparam CNT_W = `KPD_CEQ_NOISE_CNT_W;
  localparam SUM_W = `KPD_CEQ_NOISE_SUM_W;
  localparam SAMPLE_W = `KPD_CEQ_GROUP_SQ_W;
  localparam LO_W = 23;
  localparam HI_W = SUM_W - LO_W;
  localparam REQ_W = 5;
  localparam HALF_W = SIGMA_W / 2;

  // The sum is kept as a low half, a high half and the low half's carry,
  // which the next cycle adds into the high half. This splits the 45-bit add.
  reg  [   LO_W-1:0] sum_lo_reg;
  reg  [   HI_W-1:0] sum_hi_reg;
  reg                sum_carry_reg;
  reg  [  CNT_W-1:0] count_reg;
  wire [   LO_W-1:0] add_lo;
  wire [   HI_W-1:0] add_hi;
  wire               lo_carry;
  wire [   HI_W-1:0] hi_total;
  wire [  CNT_W-1:0] count_total;

  // close capture
  reg                cap_valid_reg;
  reg  [   LO_W-1:0] cap_lo_reg;
  reg  [   HI_W-1:0] cap_hi_reg;
  reg                cap_carry_reg;
  reg  [  CNT_W-1:0] cap_count_reg;
  reg  [ALPHA_W-1:0] cap_alpha_reg;
  reg  [SIGMA_W-1:0] snap_reg;
  reg                superseded_reg;

  // measured variance
  wire [   HI_W-1:0] cap_hi_full;
  // Bit 0 of the sum drops out, because the divisor is 2 count.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SUM_W-1:0] cap_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                meas_sat_reg;
  reg                meas_zero_reg;
  wire               div_busy;
  // The close pipeline has no use for the step count of its divider.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        5:0] meas_steps;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               div_done;
  wire [SIGMA_W-1:0] quotient;

  // update pipeline
  wire [SIGMA_W-1:0] measured;
  wire [   HALF_W:0] diff_low;
  wire [   HALF_W:0] diff_high;
  wire [  SIGMA_W:0] diff;
  reg                diff_valid_reg;
  reg  [ HALF_W-1:0] diff_low_reg;
  reg                diff_borrow_reg;
  reg  [ HALF_W-1:0] meas_high_reg;
  reg                step_valid_reg;
  // The update lands in 0 to 2^32 - 1, so the sign of the step is not needed
  // for a 32-bit add.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  SIGMA_W:0] step_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                next_valid_reg;
  reg  [SIGMA_W-1:0] next_reg;
  wire               close_apply;
  wire               below_floor;
  wire               close_flight;
  reg  [SIGMA_W-1:0] sigma2_next;
  reg  [SIGMA_W-1:0] sigma2_reg;
  reg                ev_floor_reg;

  // requests
  reg  [  REQ_W-1:0] deferred_reg;
  reg  [  REQ_W-1:0] owed_reg;
  reg  [  REQ_W-1:0] batch_reg;
  reg  [  REQ_W-1:0] ready_reg;
  wire               take_after;
  wire               take_plain;
  wire [  REQ_W-1:0] owed_add;
  wire               scale_busy;
  wire               scale_early;
  wire               scale_done;
  wire               scale_start;
  wire               scale_abort;
  wire [SCALE_W-1:0] new_mant;
  wire [SHIFT_W-1:0] new_shift;
  reg  [SCALE_W-1:0] mant_reg;
  reg  [SHIFT_W-1:0] shift_reg;
  reg  [SIGMA_W-1:0] source_sigma_reg;
  reg  [SCALE_W-1:0] source_scale_reg;

  assign sigma2 = sigma2_reg;
  assign scale_mant = mant_reg;
  assign scale_shift = shift_reg;
  assign ev_floor = ev_floor_reg;
  assign update_done = (ready_reg != {REQ_W{1'b0}});

  // sample sums
  assign {lo_carry, add_lo} = {1'b0, sum_lo_reg} +
      {1'b0, (sample_valid ? sample_sum[LO_W-1:0] : {LO_W{1'b0}})};
  assign add_hi = sample_valid ? {{(SUM_W - SAMPLE_W) {1'b0}}, sample_sum[SAMPLE_W-1:LO_W]} :
      {HI_W{1'b0}};
  assign hi_total = sum_hi_reg + add_hi + {{(HI_W - 1) {1'b0}}, sum_carry_reg};
  assign count_total = count_reg + (sample_valid ? {{(CNT_W - 3) {1'b0}}, sample_count} :
      {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_lo_reg    <= {LO_W{1'b0}};
      sum_hi_reg    <= {HI_W{1'b0}};
      sum_carry_reg <= 1'b0;
      count_reg     <= {CNT_W{1'b0}};
    end else if (close | take_enable) begin
      sum_lo_reg    <= {LO_W{1'b0}};
      sum_hi_reg    <= {HI_W{1'b0}};
      sum_carry_reg <= 1'b0;
      count_reg     <= {CNT_W{1'b0}};
    end else begin
      sum_lo_reg    <= add_lo;
      sum_hi_reg    <= hi_total;
      sum_carry_reg <= lo_carry;
      count_reg     <= count_total;
    end
  end

  // close capture, with sigma2 before any copy of the same cycle
  always @(posedge clk) begin
    if (close) begin
      cap_lo_reg    <= add_lo;
      cap_hi_reg    <= hi_total;
      cap_carry_reg <= lo_carry;
      cap_count_reg <= count_total;
      cap_alpha_reg <= close_alpha;
      snap_reg      <= sigma2_reg;
    end
  end

  // An enabling copy after the close overrides the close's sigma2, so the
  // close then only reports its floor event.
  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg  <= 1'b0;
      superseded_reg <= 1'b0;
    end else begin
      cap_valid_reg <= close;
      if (close) superseded_reg <= take_enable;
      else if (take_enable & close_flight) superseded_reg <= 1'b1;
    end
  end

  // measured variance, floor(sum / 2) / count
  assign cap_hi_full = cap_hi_reg + {{(HI_W - 1) {1'b0}}, cap_carry_reg};
  assign cap_sum = {cap_hi_full, cap_lo_reg};

  always @(posedge clk) begin
    if (cap_valid_reg) begin
      meas_sat_reg  <= (cap_sum[SUM_W-1-:CNT_W] >= cap_count_reg);
      meas_zero_reg <= (cap_count_reg == {CNT_W{1'b0}});
    end
  end

  kpd_ceq_noise_div #(
      .DIVISOR_W (CNT_W),
      .QUOTIENT_W(SIGMA_W),
      .DIGIT_W   (4)
  ) u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cap_valid_reg),
      .abort        (1'b0),
      .dividend_high(cap_sum[SUM_W-1-:CNT_W]),
      .dividend_low (cap_sum[SIGMA_W:1]),
      .divisor      (cap_count_reg),
      .busy         (div_busy),
      .steps_left   (meas_steps),
      .done         (div_done),
      .quotient     (quotient)
  );

  // next = sigma2 + ((measured - sigma2) >>> alpha), clamped at the floor
  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
      step_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= div_done;
      step_valid_reg <= diff_valid_reg;
      next_valid_reg <= step_valid_reg;
    end
  end

  // A 33-bit borrow chain does not fit the cycle after the divider's last
  // step, so we register the low half and its borrow there and finish the
  // high half ahead of the shift, which is only a few muxes deep.
  assign measured = meas_sat_reg ? {SIGMA_W{1'b1}} : quotient;
  assign diff_low = {1'b0, measured[HALF_W-1:0]} - {1'b0, snap_reg[HALF_W-1:0]};
  assign diff_high = {1'b0, meas_high_reg} - {1'b0, snap_reg[SIGMA_W-1:HALF_W]} -
      {{HALF_W{1'b0}}, diff_borrow_reg};
  assign diff = {diff_high, diff_low_reg};

  always @(posedge clk) begin
    if (div_done) begin
      diff_low_reg    <= diff_low[HALF_W-1:0];
      diff_borrow_reg <= diff_low[HALF_W];
      meas_high_reg   <= measured[SIGMA_W-1:HALF_W];
    end
    if (diff_valid_reg) step_reg <= $signed(diff) >>> cap_alpha_reg;
    if (step_valid_reg) next_reg <= snap_reg + step_reg[SIGMA_W-1:0];
  end

  assign close_apply = next_valid_reg;
  assign below_floor = (next_reg < floor_value);
  assign close_flight = cap_valid_reg | div_busy | div_done | diff_valid_reg | step_valid_reg |
      next_valid_reg;

  always @(*) begin
    sigma2_next = sigma2_reg;
    if (take_enable) begin
      sigma2_next = (noise_init > floor_value) ? noise_init : floor_value;
    end else if (close_apply & ~meas_zero_reg & ~superseded_reg) begin
      sigma2_next = below_floor ? floor_value : next_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sigma2_reg   <= {SIGMA_W{1'b0}};
      ev_floor_reg <= 1'b0;
    end else begin
      sigma2_reg   <= sigma2_next;
      ev_floor_reg <= close_apply & ~meas_zero_reg & below_floor;
    end
  end

  // Requests are answered in order. A copy that arrives while a close is in
  // flight waits in deferred_reg and joins the close's recompute. The close
  // restarts a recompute that has more than four steps left and takes its
  // requests along. Waiting for it would cost the close its deadline, and a
  // recompute that is nearly done is left to finish so that its copies keep
  // theirs.
  assign take_after = take & (close | close_flight);
  assign take_plain = take & ~(close | close_flight);
  assign owed_add = {{(REQ_W - 1) {1'b0}}, take_plain} +
      (close_apply ? deferred_reg + {{(REQ_W - 1) {1'b0}}, take_after} + 1'b1 : {REQ_W{1'b0}});
  assign scale_abort = close_apply & scale_early;
  assign scale_start = ~scale_busy & ~close_apply & (owed_reg != {REQ_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      deferred_reg <= {REQ_W{1'b0}};
      owed_reg     <= {REQ_W{1'b0}};
      batch_reg    <= {REQ_W{1'b0}};
      ready_reg    <= {REQ_W{1'b0}};
    end else begin
      if (close_apply) deferred_reg <= {REQ_W{1'b0}};
      else if (take_after) deferred_reg <= deferred_reg + 1'b1;

      if (scale_start) begin
        owed_reg  <= owed_add;
        batch_reg <= owed_reg;
      end else if (scale_abort) begin
        owed_reg  <= owed_reg + owed_add + batch_reg;
        batch_reg <= {REQ_W{1'b0}};
      end else begin
        owed_reg <= owed_reg + owed_add;
      end

      ready_reg <= ready_reg - {{(REQ_W - 1) {1'b0}}, update_done} +
          (scale_done ? batch_reg : {REQ_W{1'b0}});
    end
  end

  // The scale is computed from the state after the last counted request. A
  // copy that waits behind a close is already in sigma2 and the settings, so
  // we keep it away from the scale until the close is counted as well.
  always @(posedge clk) begin
    if (!rst_n) begin
      source_sigma_reg <= {SIGMA_W{1'b0}};
      source_scale_reg <= {SCALE_W{1'b0}};
    end else if (owed_add != {REQ_W{1'b0}}) begin
      source_sigma_reg <= sigma2_next;
      source_scale_reg <= llr_scale;
    end
  end

  kpd_ceq_noise_scale u_scale (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (scale_start),
      .abort      (scale_abort),
      .sigma2     (source_sigma_reg),
      .llr_scale  (source_scale_reg),
      .busy       (scale_busy),
      .early      (scale_early),
      .done       (scale_done),
      .scale_mant (new_mant),
      .scale_shift(new_shift)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      mant_reg  <= {SCALE_W{1'b0}};
      shift_reg <= {SHIFT_W{1'b0}};
    end else if (scale_done) begin
      mant_reg  <= new_mant;
      shift_reg <= new_shift;
    end
  end

endmodule
