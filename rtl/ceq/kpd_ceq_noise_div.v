// Restoring divider of the noise tracker, DIGIT_W quotient bits a cycle
//
// We compare the shifted partial remainder with every multiple of the
// divisor in parallel and keep the largest that fits. The multiples are
// formed in the start cycle from a registered divisor. The caller must give
// a high dividend part below the divisor, so the quotient fits QUOTIENT_W bits.
// Each difference is a carry-select subtraction in two halves, because a
// single borrow chain over a 32-bit divisor does not fit the cycle.
module kpd_ceq_noise_div #(
    parameter DIVISOR_W  = 12,
    parameter QUOTIENT_W = 32,
    parameter DIGIT_W    = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire                  abort,
    input  wire [ DIVISOR_W-1:0] dividend_high,
    input  wire [QUOTIENT_W-1:0] dividend_low,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire                  busy,
    output wire [           5:0] steps_left,
    output wire                  done,
    output wire [QUOTIENT_W-1:0] quotient
);

  localparam STEPS = QUOTIENT_W / DIGIT_W;
  localparam MULTIPLES = (1 << DIGIT_W) - 1;
  localparam STEP_W = DIVISOR_W + DIGIT_W;
  localparam COUNT_W = 6;
  localparam LOW_W = STEP_W / 2;
  localparam HIGH_W = STEP_W - LOW_W;

  reg     [ DIVISOR_W-1:0] rem_reg;
  reg     [QUOTIENT_W-1:0] work_reg;
  reg     [    STEP_W-1:0] multiple_reg     [1:MULTIPLES];
  reg     [   COUNT_W-1:0] steps_reg;
  reg                      busy_reg;
  reg                      done_reg;

  wire    [    STEP_W-1:0] shifted;
  reg     [   DIGIT_W-1:0] digit;
  reg     [ DIVISOR_W-1:0] next_rem;
  // Only the sign and the bits below the divisor width of a difference are
  // used, because a kept difference is below the divisor.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      STEP_W:0] diff;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [       LOW_W:0] diff_low;
  reg     [      HIGH_W:0] diff_high;
  reg     [      HIGH_W:0] diff_high_borrow;
  integer                  k;
  integer                  bit_index;

  assign busy       = busy_reg;
  assign steps_left = steps_reg;
  assign done       = done_reg;
  assign quotient   = work_reg;

  // k times the divisor by shifts and adds
  function [STEP_W-1:0] multiple;
    input [DIVISOR_W-1:0] value;
    input integer factor;
    integer b;
    begin
      multiple = {STEP_W{1'b0}};
      for (b = 0; b < DIGIT_W; b = b + 1) begin
        if (((factor >> b) & 1) == 1) multiple = multiple + ({{DIGIT_W{1'b0}}, value} << b);
      end
    end
  endfunction

  // one step
  assign shifted = {rem_reg, work_reg[QUOTIENT_W-1-:DIGIT_W]};

  always @(*) begin
    digit    = {DIGIT_W{1'b0}};
    next_rem = shifted[DIVISOR_W-1:0];
    diff     = {(STEP_W + 1) {1'b0}};
    for (k = 1; k <= MULTIPLES; k = k + 1) begin
      diff_low = {1'b0, shifted[LOW_W-1:0]} - {1'b0, multiple_reg[k][LOW_W-1:0]};
      diff_high = {1'b0, shifted[STEP_W-1:LOW_W]} - {1'b0, multiple_reg[k][STEP_W-1:LOW_W]};
      diff_high_borrow = {1'b0, shifted[STEP_W-1:LOW_W]} - {1'b0, multiple_reg[k][STEP_W-1:LOW_W]} -
          {{HIGH_W{1'b0}}, 1'b1};
      diff = {(diff_low[LOW_W] ? diff_high_borrow : diff_high), diff_low[LOW_W-1:0]};
      if (!diff[STEP_W]) begin
        digit    = k[DIGIT_W-1:0];
        next_rem = diff[DIVISOR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      for (bit_index = 1; bit_index <= MULTIPLES; bit_index = bit_index + 1) begin
        multiple_reg[bit_index] <= multiple(divisor, bit_index);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      steps_reg <= {COUNT_W{1'b0}};
      rem_reg   <= {DIVISOR_W{1'b0}};
      work_reg  <= {QUOTIENT_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        steps_reg <= STEPS[COUNT_W-1:0];
        rem_reg   <= dividend_high;
        work_reg  <= dividend_low;
      end else if (abort) begin
        busy_reg <= 1'b0;
      end else if (busy_reg) begin
        rem_reg   <= next_rem;
        work_reg  <= {work_reg[QUOTIENT_W-DIGIT_W-1:0], digit};
        steps_reg <= steps_reg - 1'b1;
        if (steps_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

endmodule
