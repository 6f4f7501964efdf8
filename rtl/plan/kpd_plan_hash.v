// USS hash seed of one CORESET: Y = A^exponent x Y(-1) mod D
//
// We read the CORESET's multiplier, seed and modulus words, reduce A and
// Y(-1) mod D on the shared divider and then square and multiply from the
// exponent's most significant set bit down. Every modular product takes the
// three-stage multiplier and one division. A modulus of 0 gives Y = 0.
`include "kpd_defs.vh"

module kpd_plan_hash (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [`KPD_CFG_ADDR_W-1:0] word_addr,
    input  wire [                7:0] exponent,
    output wire                       busy,
    output reg                        done,
    output reg  [               16:0] y,

    output reg                        rd_en,
    output reg  [`KPD_CFG_ADDR_W-1:0] rd_addr,
    input  wire [               31:0] rd_data,

    output reg         div_start,
    output reg  [ 1:0] div_size,
    output reg  [33:0] div_dividend,
    output reg  [16:0] div_divisor,
    input  wire        div_done,
    input  wire [16:0] div_remainder
);

  // states
  localparam S_IDLE = 2'd0;
  localparam S_READ = 2'd1;
  localparam S_STEP = 2'd2;
  localparam S_MODMUL = 2'd3;

  // hash steps
  localparam H_AMOD = 3'd0;
  localparam H_YMOD = 3'd1;
  localparam H_BIT = 3'd2;
  localparam H_SQUARE = 3'd3;
  localparam H_TIMES_A = 3'd4;
  localparam H_FINAL = 3'd5;
  localparam H_END = 3'd6;

  localparam DIV_SIZE_18 = 2'd1;
  localparam DIV_SIZE_34 = 2'd3;

  reg  [                1:0] state_reg;
  reg  [                2:0] step_reg;
  reg  [                2:0] bit_reg;
  reg                        started_reg;
  reg                        div_wait_reg;
  reg  [                1:0] wait_reg;
  reg  [`KPD_CFG_ADDR_W-1:0] addr_reg;
  reg  [                7:0] exponent_reg;
  reg  [                1:0] issue_reg;

  // read pipeline
  reg                        q1_valid_reg;
  reg                        q1_tag_reg;
  reg                        tag_reg;
  reg                        rsp_valid_reg;
  reg                        rsp_tag_reg;
  reg  [               31:0] rsp_data_reg;

  // operands
  reg  [               15:0] mult_reg;
  reg  [               15:0] seed_reg;
  reg  [               16:0] mod_reg;
  reg  [               16:0] a_reg;
  reg  [               16:0] y0_reg;
  reg  [               16:0] p_reg;
  reg  [               16:0] mul_x_reg;
  reg  [               16:0] mul_y_reg;
  wire [               33:0] mul_product;

  assign busy = (state_reg != S_IDLE);

  kpd_plan_modmul u_modmul (
      .clk    (clk),
      .x      (mul_x_reg),
      .y      (mul_y_reg),
      .product(mul_product)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      step_reg <= H_AMOD;
      bit_reg <= 3'd7;
      started_reg <= 1'b0;
      div_wait_reg <= 1'b0;
      wait_reg <= 2'd0;
      addr_reg <= {`KPD_CFG_ADDR_W{1'b0}};
      exponent_reg <= 8'd0;
      issue_reg <= 2'd0;
      q1_valid_reg <= 1'b0;
      q1_tag_reg <= 1'b0;
      tag_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_tag_reg <= 1'b0;
      rsp_data_reg <= 32'd0;
      mult_reg <= 16'd0;
      seed_reg <= 16'd0;
      mod_reg <= 17'd0;
      a_reg <= 17'd0;
      y0_reg <= 17'd0;
      p_reg <= 17'd0;
      mul_x_reg <= 17'd0;
      mul_y_reg <= 17'd0;
      done <= 1'b0;
      y <= 17'd0;
      rd_en <= 1'b0;
      rd_addr <= {`KPD_CFG_ADDR_W{1'b0}};
      div_start <= 1'b0;
      div_size <= DIV_SIZE_18;
      div_dividend <= 34'd0;
      div_divisor <= 17'd0;
    end else begin
      rd_en <= 1'b0;
      div_start <= 1'b0;
      done <= 1'b0;

      // read pipeline, data one cycle after the enable
      q1_valid_reg <= rd_en;
      q1_tag_reg <= tag_reg;
      rsp_valid_reg <= q1_valid_reg;
      rsp_tag_reg <= q1_tag_reg;
      rsp_data_reg <= rd_data;

      case (state_reg)
        S_IDLE: begin
          if (start) begin
            addr_reg <= word_addr;
            exponent_reg <= exponent;
            issue_reg <= 2'd0;
            state_reg <= S_READ;
          end
        end

        // multiplier and seed, then the modulus
        S_READ: begin
          if (issue_reg != 2'd2) begin
            rd_en <= 1'b1;
            rd_addr <= addr_reg + {{(`KPD_CFG_ADDR_W - 2) {1'b0}}, issue_reg};
            tag_reg <= issue_reg[0];
            issue_reg <= issue_reg + 2'd1;
          end
          if (rsp_valid_reg) begin
            if (!rsp_tag_reg) begin
              mult_reg <= rsp_data_reg[15:0];
              seed_reg <= rsp_data_reg[31:16];
            end else begin
              mod_reg <= rsp_data_reg[16:0];
              step_reg <= H_AMOD;
              bit_reg <= 3'd7;
              started_reg <= 1'b0;
              state_reg <= S_STEP;
            end
          end
        end

        S_STEP: begin
          if (mod_reg == 17'd0 || step_reg == H_END) begin
            y <= (mod_reg == 17'd0) ? 17'd0 : p_reg;
            done <= 1'b1;
            state_reg <= S_IDLE;
          end else if (step_reg == H_AMOD || step_reg == H_YMOD) begin
            if (!div_wait_reg) begin
              div_start <= 1'b1;
              div_size <= DIV_SIZE_18;
              div_dividend <= {18'd0, (step_reg == H_AMOD) ? mult_reg : seed_reg};
              div_divisor <= mod_reg;
              div_wait_reg <= 1'b1;
            end else if (div_done) begin
              div_wait_reg <= 1'b0;
              if (step_reg == H_AMOD) begin
                a_reg <= div_remainder;
                step_reg <= H_YMOD;
              end else begin
                y0_reg   <= div_remainder;
                step_reg <= H_BIT;
              end
            end
          end else if (step_reg == H_BIT) begin
            // exponent, most significant bit first
            if (!started_reg) begin
              if (exponent_reg[bit_reg]) begin
                started_reg <= 1'b1;
                p_reg <= a_reg;
              end
              if (bit_reg == 3'd0) step_reg <= H_FINAL;
              else bit_reg <= bit_reg - 3'd1;
            end else begin
              mul_x_reg <= p_reg;
              mul_y_reg <= p_reg;
              wait_reg  <= 2'd0;
              step_reg  <= H_SQUARE;
              state_reg <= S_MODMUL;
            end
          end else if (step_reg == H_SQUARE) begin
            if (exponent_reg[bit_reg]) begin
              mul_x_reg <= p_reg;
              mul_y_reg <= a_reg;
              wait_reg  <= 2'd0;
              step_reg  <= H_TIMES_A;
              state_reg <= S_MODMUL;
            end else begin
              step_reg <= H_TIMES_A;
            end
          end else if (step_reg == H_TIMES_A) begin
            if (bit_reg == 3'd0) begin
              step_reg <= H_FINAL;
            end else begin
              bit_reg  <= bit_reg - 3'd1;
              step_reg <= H_BIT;
            end
          end else begin
            mul_x_reg <= p_reg;
            mul_y_reg <= y0_reg;
            wait_reg  <= 2'd0;
            step_reg  <= H_END;
            state_reg <= S_MODMUL;
          end
        end

        // p = mul_x x mul_y mod D, then back to the step
        S_MODMUL: begin
          if (wait_reg != 2'd3) begin
            wait_reg <= wait_reg + 2'd1;
          end else if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_34;
            div_dividend <= mul_product;
            div_divisor <= mod_reg;
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            p_reg <= div_remainder;
            state_reg <= S_STEP;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

endmodule
