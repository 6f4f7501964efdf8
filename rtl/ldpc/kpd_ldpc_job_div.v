// Radix-4 restoring divider shared by the job parameter steps
//
// A start loads the dividend and divisor and the quotient digits follow two
// bits a cycle, so done rises DIVIDEND_W/2 cycles later. Quotient and
// remainder hold until the next start. We compare the shifted remainder
// against d, 2d and 3d in parallel, with 3d formed once at the start.
module kpd_ldpc_job_div #(
    parameter DIVIDEND_W = 24,
    parameter DIVISOR_W  = 15
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire                  done,
    output wire [DIVIDEND_W-1:0] quotient,
    output wire [ DIVISOR_W-1:0] remainder
);

  localparam STEPS = DIVIDEND_W / 2;
  localparam COUNT_W = 5;
  localparam PART_W = DIVISOR_W + 2;
  localparam DIFF_W = DIVISOR_W + 3;
  localparam [COUNT_W-1:0] LAST_STEP = STEPS - 1;

  reg                   busy_reg;
  reg                   done_reg;
  reg  [   COUNT_W-1:0] count_reg;
  reg  [DIVIDEND_W-1:0] work_reg;
  reg  [ DIVISOR_W-1:0] rem_reg;
  reg  [ DIVISOR_W-1:0] d1_reg;
  reg  [   DIVISOR_W:0] d2_reg;
  reg  [    PART_W-1:0] d3_reg;

  wire [    PART_W-1:0] partial;
  wire [    DIFF_W-1:0] diff1;
  wire [    DIFF_W-1:0] diff2;
  wire [    DIFF_W-1:0] diff3;
  reg  [           1:0] digit;
  reg  [ DIVISOR_W-1:0] rem_next;

  // one radix-4 step
  assign partial = {rem_reg, work_reg[DIVIDEND_W-1-:2]};
  assign diff1   = {1'b0, partial} - {3'b000, d1_reg};
  assign diff2   = {1'b0, partial} - {2'b00, d2_reg};
  assign diff3   = {1'b0, partial} - {1'b0, d3_reg};

  always @* begin
    if (!diff3[DIFF_W-1]) begin
      digit    = 2'd3;
      rem_next = diff3[DIVISOR_W-1:0];
    end else if (!diff2[DIFF_W-1]) begin
      digit    = 2'd2;
      rem_next = diff2[DIVISOR_W-1:0];
    end else if (!diff1[DIFF_W-1]) begin
      digit    = 2'd1;
      rem_next = diff1[DIVISOR_W-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = partial[DIVISOR_W-1:0];
    end
  end

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      done_reg <= busy_reg && count_reg == LAST_STEP;
      if (start) begin
        busy_reg  <= 1'b1;
        count_reg <= {COUNT_W{1'b0}};
      end else if (busy_reg) begin
        busy_reg  <= count_reg != LAST_STEP;
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  // datapath
  always @(posedge clk) begin
    if (!rst_n) begin
      work_reg <= {DIVIDEND_W{1'b0}};
      rem_reg  <= {DIVISOR_W{1'b0}};
      d1_reg   <= {DIVISOR_W{1'b0}};
      d2_reg   <= {(DIVISOR_W + 1) {1'b0}};
      d3_reg   <= {PART_W{1'b0}};
    end else if (start) begin
      work_reg <= dividend;
      rem_reg  <= {DIVISOR_W{1'b0}};
      d1_reg   <= divisor;
      d2_reg   <= {divisor, 1'b0};
      d3_reg   <= {1'b0, divisor, 1'b0} + {2'b00, divisor};
    end else if (busy_reg) begin
      work_reg <= {work_reg[DIVIDEND_W-3:0], digit};
      rem_reg  <= rem_next;
    end
  end

  assign done      = done_reg;
  assign quotient  = work_reg;
  assign remainder = rem_reg;

endmodule
