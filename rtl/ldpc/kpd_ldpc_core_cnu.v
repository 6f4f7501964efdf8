// kpd_ldpc_core check-node lanes: read pass (S4 to S7) and write pass (W1)
//
// S4: c_old from the compressed row state and the edge sign, v = sat(a - c_old)
// S5: mag = min(|v|, 127), row parity of the hard decisions of a
// S6: min1, min2, position and sign product in ping-pong slot vpar
// S7: the normalized row state of the finished slot for the C2V memory
// W1: c_new and APP = sat(v + c_new) for the write pass, from slot vpar
//
// C2V word per lane: {sign product[19], position[18:14], n2[13:7], n1[6:0]}.
module kpd_ldpc_core_cnu #(
    parameter LANES = 384
) (
    input  wire                clk,
    // S4
    input  wire [LANES*10-1:0] s4_a,
    input  wire [         4:0] s4_k,
    input  wire                s4_rowvalid,
    input  wire [LANES*20-1:0] s4_c2v,
    input  wire [   LANES-1:0] s4_esign,
    output reg  [LANES*10-1:0] s5_v,
    output reg  [   LANES-1:0] s5_hda,
    // S5
    input  wire                s5_en,
    input  wire                s5_first,
    output reg  [   LANES-1:0] parity,
    // S6
    input  wire                s6_en,
    input  wire                s6_first,
    input  wire [         4:0] s6_k,
    input  wire                s6_vpar,
    // S7
    input  wire                s7_vpar,
    output wire [LANES*20-1:0] s7_c2v,
    // W1
    input  wire                w1_vpar,
    input  wire [         4:0] w1_k,
    input  wire [LANES*10-1:0] w1_v,
    input  wire [   LANES-1:0] w1_hda,
    output wire [LANES*10-1:0] w1_app,
    output wire [   LANES-1:0] w1_diff
);

  // saturate an 11-bit signed value to +-511
  function [9:0] sat10;
    input [10:0] x;
    begin
      if (!x[10] && x[9]) sat10 = 10'sd511;
      else if (x[10] && !x[9]) sat10 = -10'sd511;
      else if (x == 11'h600) sat10 = -10'sd511;
      else sat10 = x[9:0];
    end
  endfunction

  // floor(3m / 4)
  /* verilator lint_off UNUSEDSIGNAL */
  function [6:0] norm;
    input [6:0] m;
    reg [8:0] t;
    begin
      t    = {2'b00, m} + {1'b0, m, 1'b0};
      norm = t[8:2];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [6:0] mag_q[0:LANES-1];
  reg       sgn_q[0:LANES-1];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      // ping-pong row state
      reg  [6:0] min1 [0:1];
      reg  [6:0] min2 [0:1];
      reg  [4:0] pos  [0:1];
      reg        sp   [0:1];

      // S4
      wire [9:0] a     = s4_a[g*10+:10];
      wire [6:0] c_n1  = s4_c2v[g*20+:7];
      wire [6:0] c_n2  = s4_c2v[g*20+7+:7];
      wire [4:0] c_pos = s4_c2v[g*20+14+:5];
      wire       c_sp  = s4_c2v[g*20+19];
      wire [6:0] c_m   = (s4_k == c_pos) ? c_n2 : c_n1;
      wire       c_neg = c_sp ^ s4_esign[g];
      wire [10:0] a_ext = {a[9], a};
      wire [10:0] m_ext = {4'd0, c_m};
      wire [10:0] v_raw = !s4_rowvalid ? a_ext : (c_neg ? a_ext + m_ext : a_ext - m_ext);

      always @(posedge clk) begin
        s5_v[g*10+:10] <= sat10(v_raw);
        s5_hda[g]      <= a[9];
      end

      // S5
      wire [9:0] v5    = s5_v[g*10+:10];
      wire [9:0] abs5  = v5[9] ? (~v5 + 10'd1) : v5;
      wire [6:0] mag5  = (abs5 > 10'd127) ? 7'd127 : abs5[6:0];
      always @(posedge clk) begin
        if (s5_en) begin
          mag_q[g]  <= mag5;
          sgn_q[g]  <= v5[9];
          parity[g] <= s5_first ? s5_hda[g] : (parity[g] ^ s5_hda[g]);
        end
      end

      // S6
      wire [6:0] o_m1 = s6_first ? 7'd127 : min1[s6_vpar];
      wire [6:0] o_m2 = s6_first ? 7'd127 : min2[s6_vpar];
      wire [4:0] o_ps = s6_first ? 5'd0 : pos[s6_vpar];
      wire       o_sp = s6_first ? 1'b0 : sp[s6_vpar];
      always @(posedge clk) begin
        if (s6_en) begin
          if (mag_q[g] < o_m1) begin
            min1[s6_vpar] <= mag_q[g];
            min2[s6_vpar] <= o_m1;
            pos[s6_vpar]  <= s6_k;
          end else begin
            min1[s6_vpar] <= o_m1;
            min2[s6_vpar] <= (mag_q[g] < o_m2) ? mag_q[g] : o_m2;
            pos[s6_vpar]  <= o_ps;
          end
          sp[s6_vpar] <= o_sp ^ sgn_q[g];
        end
      end

      // S7
      assign s7_c2v[g*20+:20] = {sp[s7_vpar], pos[s7_vpar], norm(min2[s7_vpar]), norm(min1[s7_vpar])};

      // W1
      wire [9:0]  wv    = w1_v[g*10+:10];
      wire [6:0]  w_m   = (w1_k == pos[w1_vpar]) ? norm(min2[w1_vpar]) : norm(min1[w1_vpar]);
      wire        w_neg = sp[w1_vpar] ^ wv[9];
      wire [10:0] wv_ext = {wv[9], wv};
      wire [10:0] wm_ext = {4'd0, w_m};
      wire [9:0]  app   = sat10(w_neg ? wv_ext - wm_ext : wv_ext + wm_ext);
      assign w1_app[g*10+:10] = app;
      assign w1_diff[g]       = app[9] ^ w1_hda[g];
    end
  endgenerate

endmodule
