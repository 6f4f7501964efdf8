// Noise variance and LLR scale of every cell
//
// We register the sample stream and the copy pulses once and hand them to
// one tracker per cell, so the four cells meet their deadlines independently.
// Samples and a close of the same cycle belong to the closing symbol, and a
// copy of the same cycle comes after both.
`include "kpd_ceq_defs.vh"

module kpd_ceq_noise (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          noise_valid,
    input  wire [                   `KPD_CEQ_CELL_W-1:0] noise_cell,
    input  wire [               `KPD_CEQ_GROUP_SQ_W-1:0] noise_sum,
    input  wire [                                   2:0] noise_count,
    input  wire                                          noise_close,
    input  wire [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active,
    input  wire [                  `KPD_CEQ_SIGMA_W-1:0] noise_floor,
    input  wire [                    `KPD_CEQ_CELLS-1:0] commit_take,
    output wire [                    `KPD_CEQ_CELLS-1:0] update_done,
    output wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SCALE_W-1:0] scale_mant,
    output wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SHIFT_W-1:0] scale_shift,
    output wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SIGMA_W-1:0] noise_est,
    output wire [                    `KPD_CEQ_CELLS-1:0] ev_floor
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CELL_W = `KPD_CEQ_CELL_W;
  localparam CFG_W = `KPD_CEQ_CELL_CFG_W;
  localparam SIGMA_W = `KPD_CEQ_SIGMA_W;
  localparam SCALE_W = `KPD_CEQ_SCALE_W;
  localparam SHIFT_W = `KPD_CEQ_SHIFT_W;
  localparam ALPHA_W = `KPD_CEQ_ALPHA_W;
  localparam SAMPLE_W = `KPD_CEQ_GROUP_SQ_W;

  // input stage
  reg                         in_valid_reg;
  reg     [       CELL_W-1:0] in_cell_reg;
  reg     [     SAMPLE_W-1:0] in_sum_reg;
  reg     [              2:0] in_count_reg;
  reg                         in_close_reg;
  reg     [      ALPHA_W-1:0] in_alpha_reg;
  reg     [        CELLS-1:0] take_reg;
  reg     [        CELLS-1:0] enable_prev_reg;
  reg     [      ALPHA_W-1:0] alpha_sel;
  wire    [CELLS*ALPHA_W-1:0] alphas;
  wire    [      SIGMA_W-1:0] floor_value;
  integer                     index;

  // NOISE_FLOOR of 0 is taken as 1
  assign floor_value = (noise_floor == {SIGMA_W{1'b0}}) ? {{(SIGMA_W - 1) {1'b0}}, 1'b1} :
      noise_floor;

  // alpha of the closing cell as it is in the close cycle
  always @(*) begin
    alpha_sel = {ALPHA_W{1'b0}};
    for (index = 0; index < CELLS; index = index + 1) begin
      if (noise_cell == index[CELL_W-1:0]) begin
        alpha_sel = alphas[index*ALPHA_W+:ALPHA_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg    <= 1'b0;
      in_close_reg    <= 1'b0;
      take_reg        <= {CELLS{1'b0}};
      enable_prev_reg <= {CELLS{1'b0}};
    end else begin
      in_valid_reg <= noise_valid;
      in_close_reg <= noise_close;
      take_reg     <= commit_take;
      for (index = 0; index < CELLS; index = index + 1) begin
        enable_prev_reg[index] <= cell_active[index*CFG_W+`KPD_CEQ_C_ENABLE];
      end
    end
  end

  always @(posedge clk) begin
    in_cell_reg  <= noise_cell;
    in_sum_reg   <= noise_sum;
    in_count_reg <= noise_count;
    in_alpha_reg <= alpha_sel;
  end

  // one tracker per cell
  genvar c;
  generate
    for (c = 0; c < CELLS; c = c + 1) begin : g_cell
      localparam [CELL_W-1:0] CELL_ID = c;
      // The antenna count is the estimator's, not the tracker's.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CFG_W-1:0] settings = cell_active[c*CFG_W+:CFG_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire             take_enable;

      assign alphas[c*ALPHA_W+:ALPHA_W] = settings[`KPD_CEQ_C_ALPHA];

      // enabled by this copy when the enable bit rose across it
      assign take_enable = take_reg[c] & ~enable_prev_reg[c] & settings[`KPD_CEQ_C_ENABLE];

      kpd_ceq_noise_cell u_cell (
          .clk         (clk),
          .rst_n       (rst_n),
          .sample_valid(in_valid_reg & (in_cell_reg == CELL_ID)),
          .sample_sum  (in_sum_reg),
          .sample_count(in_count_reg),
          .close       (in_close_reg & (in_cell_reg == CELL_ID)),
          .close_alpha (in_alpha_reg),
          .take        (take_reg[c]),
          .take_enable (take_enable),
          .noise_init  (settings[`KPD_CEQ_C_NOISE_INIT]),
          .floor_value (floor_value),
          .llr_scale   (settings[`KPD_CEQ_C_LLR_SCALE]),
          .update_done (update_done[c]),
          .sigma2      (noise_est[c*SIGMA_W+:SIGMA_W]),
          .scale_mant  (scale_mant[c*SCALE_W+:SCALE_W]),
          .scale_shift (scale_shift[c*SHIFT_W+:SHIFT_W]),
          .ev_floor    (ev_floor[c])
      );
    end
  endgenerate

endmodule
