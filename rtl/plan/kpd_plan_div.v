// Radix-4 restoring divider shared by both planning passes
//
// We retire two quotient bits a cycle by comparing the shifted partial
// remainder with d, 2d and 3d in parallel. The caller picks one of four
// dividend widths, so short divisions finish early. A zero divisor gives an
// undefined result and the passes never start one.
`include "kpd_defs.vh"

module kpd_plan_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [ 1:0] size,
    input  wire [33:0] dividend,
    input  wire [16:0] divisor,
    output wire        done,
    output wire [33:0] quotient,
    output wire [16:0] remainder
);

  localparam SIZE_10 = 2'd0;
  localparam SIZE_18 = 2'd1;
  localparam SIZE_22 = 2'd2;

  reg  [33:0] work_reg;
  reg  [16:0] rem_reg;
  reg  [18:0] div1_reg;
  reg  [18:0] div2_reg;
  reg  [18:0] div3_reg;
  reg  [ 4:0] steps_reg;
  reg         busy_reg;
  reg         done_reg;

  wire [18:0] shifted;
  // A selected difference is below the divisor, so bits 18:17 are never used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] diff1;
  wire [19:0] diff2;
  wire [19:0] diff3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ 1:0] digit;
  reg  [16:0] next_rem;

  assign done      = done_reg;
  assign quotient  = work_reg;
  assign remainder = rem_reg;

  // one radix-4 step
  assign shifted   = {rem_reg, work_reg[33:32]};
  assign diff1     = {1'b0, shifted} - {1'b0, div1_reg};
  assign diff2     = {1'b0, shifted} - {1'b0, div2_reg};
  assign diff3     = {1'b0, shifted} - {1'b0, div3_reg};

  always @(*) begin
    if (!diff3[19]) begin
      digit    = 2'd3;
      next_rem = diff3[16:0];
    end else if (!diff2[19]) begin
      digit    = 2'd2;
      next_rem = diff2[16:0];
    end else if (!diff1[19]) begin
      digit    = 2'd1;
      next_rem = diff1[16:0];
    end else begin
      digit    = 2'd0;
      next_rem = shifted[16:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done_reg  <= 1'b0;
      steps_reg <= 5'd0;
      work_reg  <= 34'd0;
      rem_reg   <= 17'd0;
      div1_reg  <= 19'd0;
      div2_reg  <= 19'd0;
      div3_reg  <= 19'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg <= 1'b1;
        rem_reg  <= 17'd0;
        div1_reg <= {2'b00, divisor};
        div2_reg <= {1'b0, divisor, 1'b0};
        div3_reg <= {2'b00, divisor} + {1'b0, divisor, 1'b0};
        case (size)
          SIZE_10: begin
            work_reg  <= {dividend[9:0], 24'd0};
            steps_reg <= 5'd5;
          end
          SIZE_18: begin
            work_reg  <= {dividend[17:0], 16'd0};
            steps_reg <= 5'd9;
          end
          SIZE_22: begin
            work_reg  <= {dividend[21:0], 12'd0};
            steps_reg <= 5'd11;
          end
          default: begin
            work_reg  <= dividend;
            steps_reg <= 5'd17;
          end
        endcase
      end else if (busy_reg) begin
        rem_reg   <= next_rem;
        work_reg  <= {work_reg[31:0], digit};
        steps_reg <= steps_reg - 5'd1;
        if (steps_reg == 5'd1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

endmodule
