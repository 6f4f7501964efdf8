// Polar f/g processing element row for one path
`include "kpd_defs.vh"

module kpd_scl_pe #(
    parameter LANES = 32
) (
    input  wire                           g_mode,
    input  wire [LANES*`KPD_CH_LLR_W-1:0] s_a,
    input  wire [LANES*`KPD_CH_LLR_W-1:0] s_b,
    input  wire [              LANES-1:0] s_u,
    output wire [LANES*`KPD_CH_LLR_W-1:0] m_llr
);

  localparam LLR_W = `KPD_CH_LLR_W;
  localparam LLR_MAX = (1 << (LLR_W - 1)) - 1;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [LLR_W-1:0] a;
      wire signed [LLR_W-1:0] b;
      wire        [LLR_W-1:0] a_mag;
      wire        [LLR_W-1:0] b_mag;
      wire        [LLR_W-1:0] min_mag;
      wire        [LLR_W-1:0] f_llr;
      wire signed [  LLR_W:0] g_sum;
      wire        [LLR_W-1:0] g_llr;

      assign a = s_a[lane*LLR_W+:LLR_W];
      assign b = s_b[lane*LLR_W+:LLR_W];

      // f: sign product times the smaller magnitude
      assign a_mag = a[LLR_W-1] ? -a : a;
      assign b_mag = b[LLR_W-1] ? -b : b;
      assign min_mag = (a_mag < b_mag) ? a_mag : b_mag;
      assign f_llr = (a[LLR_W-1] ^ b[LLR_W-1]) ? -min_mag : min_mag;

      // g: b plus or minus a, saturated
      assign g_sum = s_u[lane] ? ({b[LLR_W-1], b} - {a[LLR_W-1], a}) : ({b[LLR_W-1], b} + {a[LLR_W-1], a});
      assign g_llr = (g_sum > LLR_MAX) ? LLR_MAX[LLR_W-1:0] :
                     (g_sum < -LLR_MAX) ? -LLR_MAX[LLR_W-1:0] : g_sum[LLR_W-1:0];

      assign m_llr[lane*LLR_W+:LLR_W] = g_mode ? g_llr : f_llr;
    end
  endgenerate

endmodule
