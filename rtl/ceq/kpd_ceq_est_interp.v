// Interpolation of the estimator to payload REs 0, 2 and 3
//
// H of the previous DMRS is kept from the group before, which is always the
// group just ahead in the same unit because units are contiguous in the
// token stream. The edge groups of a unit take the nearest DMRS.
`include "kpd_ceq_defs.vh"

module kpd_ceq_est_interp #(
    parameter INFO_W = 34,
    parameter NOISE_PART_W = 19
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       h_valid,
    input  wire                                       h_marker,
    input  wire [                         INFO_W-1:0] h_info,
    input  wire [             `KPD_CEQ_PAYLOAD_W-1:0] h_payload,
    input  wire [`KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] h_cur,
    input  wire [`KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] h_next,
    input  wire                                       h_first,
    input  wire                                       h_last,
    input  wire                                       h_sample,
    input  wire [                   NOISE_PART_W-1:0] h_noise_high,
    input  wire [                   NOISE_PART_W-1:0] h_noise_cross,
    input  wire [                   NOISE_PART_W-1:0] h_noise_low,
    output reg                                        out_valid,
    output reg  [                         INFO_W-1:0] out_info,
    output reg  [             `KPD_CEQ_PAYLOAD_W-1:0] out_payload,
    output reg  [             `KPD_CEQ_PAYLOAD_W-1:0] out_channel,
    output reg                                        out_sample,
    output reg  [            `KPD_CEQ_GROUP_SQ_W-1:0] out_noise
);

  localparam PARTS = 2 * `KPD_CEQ_ANTENNAS;
  localparam LS_W = `KPD_CEQ_LS_W;
  localparam ACC_W = LS_W + 3;
  localparam LANE_W = `KPD_CEQ_RE_W;
  localparam PAYLOAD_RES = `KPD_CEQ_PAYLOAD_RES;
  localparam NOISE_W = `KPD_CEQ_GROUP_SQ_W;
  localparam BYTE_W = LS_W / 2;

  // noise of the group from its byte sums, (high << 16) + (cross << 9) + low
  wire [NOISE_W-1:0] noise_high = {h_noise_high, {(2 * BYTE_W) {1'b0}}};
  wire [NOISE_W-1:0] noise_cross = {
    {(NOISE_W - NOISE_PART_W - BYTE_W - 1) {1'b0}}, h_noise_cross, {(BYTE_W + 1) {1'b0}}
  };
  wire [NOISE_W-1:0] noise_low = {{(NOISE_W - NOISE_PART_W) {1'b0}}, h_noise_low};
  wire [NOISE_W-1:0] noise = noise_high + noise_cross + noise_low;

  reg [`KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] h_prev_reg;
  reg [`KPD_CEQ_PAYLOAD_W-1:0] channel;
  reg signed [ACC_W-1:0] h_p;
  reg signed [ACC_W-1:0] h_c;
  reg signed [ACC_W-1:0] h_n;
  // A weighted mean of 16-bit values fits 16 bits, so the guard bits of the
  // results are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [ACC_W-1:0] re0;
  reg signed [ACC_W-1:0] re2;
  reg signed [ACC_W-1:0] re3;
  /* verilator lint_on UNUSEDSIGNAL */

  integer part;
  integer lane;

  // part p is I (even) or Q (odd) of antenna p / 2
  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      h_p = {{(ACC_W - LS_W) {h_prev_reg[LS_W*part+LS_W-1]}}, h_prev_reg[LS_W*part+:LS_W]};
      h_c = {{(ACC_W - LS_W) {h_cur[LS_W*part+LS_W-1]}}, h_cur[LS_W*part+:LS_W]};
      h_n = {{(ACC_W - LS_W) {h_next[LS_W*part+LS_W-1]}}, h_next[LS_W*part+:LS_W]};
      if (h_first) re0 = h_c;
      else re0 = (h_p + 3 * h_c + 2) >>> 2;
      if (h_last) begin
        re2 = h_c;
        re3 = h_c;
      end else begin
        re2 = (3 * h_c + h_n + 2) >>> 2;
        re3 = (h_c + h_n + 1) >>> 1;
      end
      lane = PAYLOAD_RES * (part / 2);
      channel[LANE_W*lane+LS_W*(part%2)+:LS_W] = re0[LS_W-1:0];
      channel[LANE_W*(lane+1)+LS_W*(part%2)+:LS_W] = re2[LS_W-1:0];
      channel[LANE_W*(lane+2)+LS_W*(part%2)+:LS_W] = re3[LS_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (h_valid && !h_marker) h_prev_reg <= h_cur;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= h_valid;
    end
  end

  always @(posedge clk) begin
    if (h_valid) begin
      out_info    <= h_info;
      out_payload <= h_payload;
      out_channel <= channel;
      out_sample  <= h_sample;
      out_noise   <= noise;
    end
  end

endmodule
