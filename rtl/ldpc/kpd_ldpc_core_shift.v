// kpd_ldpc_core cyclic shifter, any lifting size, two register stages
//
// out[l] = in[(l + d) mod Zc] for l < Zc, with dz = Zc - d (1 .. Zc). Two
// logarithmic shifters (in >> d and in << dz lanes) and a lane select
// l < dz; lanes at and above Zc are don't care. Stage 1 shifts by the low
// five bits, stage 2 by the high bits and selects.
module kpd_ldpc_core_shift #(
    parameter LANES = 384,
    parameter W     = 10
) (
    input  wire               clk,
    input  wire [LANES*W-1:0] in_data,
    input  wire [        8:0] d,
    input  wire [        8:0] dz,
    output reg  [LANES*W-1:0] out_data
);

  reg [LANES*W-1:0] a_q;
  reg [LANES*W-1:0] b_q;
  reg [        3:0] d_hi_q;
  reg [        3:0] dz_hi_q;
  reg [  LANES-1:0] sel_q;

  // one mux level per shift bit, in whole lanes
  integer b, bh;
  reg [LANES*W-1:0] a_sh, b_sh, a_out, b_out;
  always @(*) begin
    a_sh = in_data;
    b_sh = in_data;
    for (b = 0; b < 5; b = b + 1) begin
      if (d[b]) a_sh = a_sh >> ((1 << b) * W);
      if (dz[b]) b_sh = b_sh << ((1 << b) * W);
    end
  end

  integer l;
  reg [LANES-1:0] sel_c;
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) sel_c[l] = (l < dz);
  end

  always @(posedge clk) begin
    a_q     <= a_sh;
    b_q     <= b_sh;
    d_hi_q  <= d[8:5];
    dz_hi_q <= dz[8:5];
    sel_q   <= sel_c;
  end

  always @(*) begin
    a_out = a_q;
    b_out = b_q;
    for (bh = 0; bh < 4; bh = bh + 1) begin
      if (d_hi_q[bh]) a_out = a_out >> ((32 << bh) * W);
      if (dz_hi_q[bh]) b_out = b_out << ((32 << bh) * W);
    end
  end

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      always @(posedge clk) begin
        out_data[g*W+:W] <= sel_q[g] ? a_out[g*W+:W] : b_out[g*W+:W];
      end
    end
  endgenerate

endmodule
