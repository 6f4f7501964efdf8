// Decode and CCE limits of one cell, scaled for carrier aggregation
//
// We start from the configured limits of the cell's numerology. When the
// configured cells outnumber the capability, each limit is also capped at
// capability x limit x cells of the numerology / configured cells, which takes
// two divisions on the shared divider.
`include "kpd_defs.vh"

module kpd_plan_limits (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       start,
    input  wire [1:0] mu_index,
    output wire       busy,
    output wire       done,

    input wire [6*`KPD_CELLS-1:0] cfg_m_max,
    input wire [8*`KPD_CELLS-1:0] cfg_c_max,
    input wire [             4:0] cfg_n_cap,
    input wire [4*`KPD_CELLS-1:0] cfg_n_cells,

    output reg [5:0] m_limit,
    output reg [7:0] c_limit,

    output reg         div_start,
    output reg  [ 1:0] div_size,
    output reg  [33:0] div_dividend,
    output reg  [16:0] div_divisor,
    input  wire        div_done,
    input  wire [33:0] div_quotient
);

  // states
  localparam S_IDLE = 3'd0;
  localparam S_SCALE = 3'd1;
  localparam S_PRODUCT = 3'd2;
  localparam S_DIV_M = 3'd3;
  localparam S_DIV_C = 3'd4;

  localparam DIV_SIZE_18 = 2'd1;

  reg [2:0] state_reg;
  reg [1:0] mu_index_reg;
  reg div_wait_reg;
  reg [10:0] cap_m_reg;
  reg [12:0] cap_c_reg;
  reg [3:0] n_cells_mu_reg;
  reg [16:0] prod_m_reg;
  reg [16:0] prod_c_reg;
  reg [5:0] cell_sum_reg;

  // The numerology index is registered at the start, and the cell count of
  // that numerology in S_SCALE, so neither the select nor the configuration
  // port is in front of the products of S_PRODUCT.
  wire [5:0] m_max = cfg_m_max[mu_index_reg*6+:6];
  wire [7:0] c_max = cfg_c_max[mu_index_reg*8+:8];
  wire [3:0] n_cells_mu = cfg_n_cells[mu_index_reg*4+:4];
  wire over_cap = (cell_sum_reg > {1'b0, cfg_n_cap});

  assign busy = (state_reg != S_IDLE);
  assign done = ((state_reg == S_PRODUCT) && !over_cap) ||
      ((state_reg == S_DIV_C) && div_wait_reg && div_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      mu_index_reg <= 2'd0;
      div_wait_reg <= 1'b0;
      m_limit <= 6'd0;
      c_limit <= 8'd0;
      cap_m_reg <= 11'd0;
      cap_c_reg <= 13'd0;
      n_cells_mu_reg <= 4'd0;
      prod_m_reg <= 17'd0;
      prod_c_reg <= 17'd0;
      cell_sum_reg <= 6'd0;
      div_start <= 1'b0;
      div_size <= DIV_SIZE_18;
      div_dividend <= 34'd0;
      div_divisor <= 17'd0;
    end else begin
      div_start <= 1'b0;

      case (state_reg)
        S_IDLE: begin
          if (start) begin
            mu_index_reg <= mu_index;
            state_reg <= S_SCALE;
          end
        end

        S_SCALE: begin
          cap_m_reg <= cfg_n_cap * m_max;
          cap_c_reg <= cfg_n_cap * c_max;
          n_cells_mu_reg <= n_cells_mu;
          cell_sum_reg <= {2'd0, cfg_n_cells[3:0]} + {2'd0, cfg_n_cells[7:4]} +
              {2'd0, cfg_n_cells[11:8]} + {2'd0, cfg_n_cells[15:12]};
          m_limit <= m_max;
          c_limit <= c_max;
          state_reg <= S_PRODUCT;
        end

        S_PRODUCT: begin
          prod_m_reg <= {6'd0, cap_m_reg} * {13'd0, n_cells_mu_reg};
          prod_c_reg <= {4'd0, cap_c_reg} * {13'd0, n_cells_mu_reg};
          if (over_cap) state_reg <= S_DIV_M;
          else state_reg <= S_IDLE;
        end

        S_DIV_M: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_18;
            div_dividend <= {17'd0, prod_m_reg};
            div_divisor <= {11'd0, cell_sum_reg};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            if (div_quotient < {28'd0, m_limit}) m_limit <= div_quotient[5:0];
            state_reg <= S_DIV_C;
          end
        end

        S_DIV_C: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_18;
            div_dividend <= {17'd0, prod_c_reg};
            div_divisor <= {11'd0, cell_sum_reg};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            if (div_quotient < {26'd0, c_limit}) c_limit <= div_quotient[7:0];
            state_reg <= S_IDLE;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

endmodule
