// Channel estimator: LS, smoothing, interpolation and noise samples
//
// Tokens first wait out the DMRS latency so that the LS estimate can be
// formed, then sit in an in-order queue until the look-ahead of their unit
// is there, and then pass through a fixed pipeline of five stages: window,
// sums, multiplies, rounding and interpolation. The noise samples and the
// symbol close leave in the same cycle as their token, so a close always
// follows the samples of every token before it.
`include "kpd_ceq_defs.vh"

module kpd_ceq_est (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           grp_valid,
    input  wire                           grp_marker,
    input  wire                           grp_zero_valid,
    input  wire [    `KPD_CEQ_CELL_W-1:0] grp_cell,
    input  wire [    `KPD_CEQ_SLOT_W-1:0] grp_slot,
    input  wire [     `KPD_CEQ_SYM_W-1:0] grp_symbol,
    input  wire [     `KPD_CEQ_PRB_W-1:0] grp_prb,
    input  wire [   `KPD_CEQ_GROUP_W-1:0] grp_group,
    input  wire [`KPD_CEQ_RE_TDATA_W-1:0] grp_data,
    input  wire                           grp_run_start,
    input  wire                           grp_unit_start,
    input  wire                           grp_unit_end,
    input  wire                           grp_run_end,
    input  wire                           grp_adjacent,
    input  wire                           grp_tlast,
    input  wire [                    1:0] grp_antennas,
    input  wire [                    1:0] grp_width,
    input  wire [  `KPD_CEQ_CREDIT_W-1:0] grp_credit,
    input  wire [   `KPD_CEQ_SCALE_W-1:0] grp_scale_mant,
    input  wire [   `KPD_CEQ_SHIFT_W-1:0] grp_scale_shift,
    input  wire                           ref_valid,
    input  wire [  `KPD_CEQ_REF_BITS-1:0] ref_bits,
    output wire                           est_valid,
    output wire                           est_marker,
    output wire                           est_zero_valid,
    output wire [    `KPD_CEQ_CELL_W-1:0] est_cell,
    output wire [    `KPD_CEQ_SLOT_W-1:0] est_slot,
    output wire [     `KPD_CEQ_SYM_W-1:0] est_symbol,
    output wire [     `KPD_CEQ_PRB_W-1:0] est_prb,
    output wire [   `KPD_CEQ_GROUP_W-1:0] est_group,
    output wire                           est_run_start,
    output wire                           est_run_end,
    output wire                           est_adjacent,
    output wire                           est_tlast,
    output wire [                    1:0] est_antennas,
    output wire [  `KPD_CEQ_CREDIT_W-1:0] est_credit,
    output wire [   `KPD_CEQ_SCALE_W-1:0] est_scale_mant,
    output wire [   `KPD_CEQ_SHIFT_W-1:0] est_scale_shift,
    output wire [ `KPD_CEQ_PAYLOAD_W-1:0] est_payload,
    output wire [ `KPD_CEQ_PAYLOAD_W-1:0] est_channel,
    output wire                           noise_valid,
    output wire [    `KPD_CEQ_CELL_W-1:0] noise_cell,
    output wire [`KPD_CEQ_GROUP_SQ_W-1:0] noise_sum,
    output wire [                    2:0] noise_count,
    output wire                           noise_close
);

  // fields that ride along with a token
  localparam INFO_W = 1 + 1 + `KPD_CEQ_CELL_W + `KPD_CEQ_SLOT_W + `KPD_CEQ_SYM_W +
      `KPD_CEQ_PRB_W + `KPD_CEQ_GROUP_W + 1 + 1 + 1 + 1 + 2 + `KPD_CEQ_CREDIT_W +
      `KPD_CEQ_SCALE_W + `KPD_CEQ_SHIFT_W;
  localparam LS_ALL_W = `KPD_CEQ_ANTENNAS * `KPD_CEQ_RE_W;
  // sums of eight byte products, high, cross and low, of the noise samples
  localparam NOISE_PART_W = `KPD_CEQ_LS_W + 3;

  wire [            INFO_W-1:0] grp_info;

  // aligned tokens with their LS values
  wire                          ls_valid;
  wire                          ls_marker;
  wire                          ls_unit_start;
  wire                          ls_unit_end;
  wire [                   1:0] ls_width;
  wire [            INFO_W-1:0] ls_info;
  wire [          LS_ALL_W-1:0] ls_dmrs;
  wire [`KPD_CEQ_PAYLOAD_W-1:0] ls_payload;

  // released window
  wire                          win_valid;
  wire                          win_marker;
  wire [            INFO_W-1:0] win_info;
  wire [`KPD_CEQ_PAYLOAD_W-1:0] win_payload;
  wire [        8*LS_ALL_W-1:0] win_ls;
  wire [                   7:0] win_mask_cur;
  wire [                   7:0] win_mask_next;
  wire [                   2:0] win_count_cur;
  wire [                   2:0] win_count_next;
  wire                          win_first;
  wire                          win_last;
  wire                          win_sample;

  // smoothed estimates
  wire                          h_valid;
  wire                          h_marker;
  wire [            INFO_W-1:0] h_info;
  wire [`KPD_CEQ_PAYLOAD_W-1:0] h_payload;
  wire [          LS_ALL_W-1:0] h_cur;
  wire [          LS_ALL_W-1:0] h_next;
  wire                          h_first;
  wire                          h_last;
  wire                          h_sample;
  wire [      NOISE_PART_W-1:0] h_noise_high;
  wire [      NOISE_PART_W-1:0] h_noise_cross;
  wire [      NOISE_PART_W-1:0] h_noise_low;

  // output stage
  wire [            INFO_W-1:0] out_info;
  wire                          out_sample;

  assign grp_info = {
    grp_marker,
    grp_zero_valid,
    grp_cell,
    grp_slot,
    grp_symbol,
    grp_prb,
    grp_group,
    grp_run_start,
    grp_run_end,
    grp_adjacent,
    grp_tlast,
    grp_antennas,
    grp_credit,
    grp_scale_mant,
    grp_scale_shift
  };

  kpd_ceq_est_ls #(
      .INFO_W(INFO_W)
  ) u_ls (
      .clk           (clk),
      .rst_n         (rst_n),
      .grp_valid     (grp_valid),
      .grp_marker    (grp_marker),
      .grp_unit_start(grp_unit_start),
      .grp_unit_end  (grp_unit_end),
      .grp_width     (grp_width),
      .grp_antennas  (grp_antennas),
      .grp_group     (grp_group),
      .grp_data      (grp_data),
      .grp_info      (grp_info),
      .ref_valid     (ref_valid),
      .ref_bits      (ref_bits),
      .ls_valid      (ls_valid),
      .ls_marker     (ls_marker),
      .ls_unit_start (ls_unit_start),
      .ls_unit_end   (ls_unit_end),
      .ls_width      (ls_width),
      .ls_info       (ls_info),
      .ls_dmrs       (ls_dmrs),
      .ls_payload    (ls_payload)
  );

  kpd_ceq_est_queue #(
      .INFO_W(INFO_W)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .ls_valid      (ls_valid),
      .ls_marker     (ls_marker),
      .ls_unit_start (ls_unit_start),
      .ls_unit_end   (ls_unit_end),
      .ls_width      (ls_width),
      .ls_info       (ls_info),
      .ls_dmrs       (ls_dmrs),
      .ls_payload    (ls_payload),
      .win_valid     (win_valid),
      .win_marker    (win_marker),
      .win_info      (win_info),
      .win_payload   (win_payload),
      .win_ls        (win_ls),
      .win_mask_cur  (win_mask_cur),
      .win_mask_next (win_mask_next),
      .win_count_cur (win_count_cur),
      .win_count_next(win_count_next),
      .win_first     (win_first),
      .win_last      (win_last),
      .win_sample    (win_sample)
  );

  kpd_ceq_est_smooth #(
      .INFO_W      (INFO_W),
      .NOISE_PART_W(NOISE_PART_W)
  ) u_smooth (
      .clk           (clk),
      .rst_n         (rst_n),
      .win_valid     (win_valid),
      .win_marker    (win_marker),
      .win_info      (win_info),
      .win_payload   (win_payload),
      .win_ls        (win_ls),
      .win_mask_cur  (win_mask_cur),
      .win_mask_next (win_mask_next),
      .win_count_cur (win_count_cur),
      .win_count_next(win_count_next),
      .win_first     (win_first),
      .win_last      (win_last),
      .win_sample    (win_sample),
      .h_valid       (h_valid),
      .h_marker      (h_marker),
      .h_info        (h_info),
      .h_payload     (h_payload),
      .h_cur         (h_cur),
      .h_next        (h_next),
      .h_first       (h_first),
      .h_last        (h_last),
      .h_sample      (h_sample),
      .h_noise_high  (h_noise_high),
      .h_noise_cross (h_noise_cross),
      .h_noise_low   (h_noise_low)
  );

  kpd_ceq_est_interp #(
      .INFO_W      (INFO_W),
      .NOISE_PART_W(NOISE_PART_W)
  ) u_interp (
      .clk          (clk),
      .rst_n        (rst_n),
      .h_valid      (h_valid),
      .h_marker     (h_marker),
      .h_info       (h_info),
      .h_payload    (h_payload),
      .h_cur        (h_cur),
      .h_next       (h_next),
      .h_first      (h_first),
      .h_last       (h_last),
      .h_sample     (h_sample),
      .h_noise_high (h_noise_high),
      .h_noise_cross(h_noise_cross),
      .h_noise_low  (h_noise_low),
      .out_valid    (est_valid),
      .out_info     (out_info),
      .out_payload  (est_payload),
      .out_channel  (est_channel),
      .out_sample   (out_sample),
      .out_noise    (noise_sum)
  );

  assign {est_marker, est_zero_valid, est_cell, est_slot, est_symbol, est_prb, est_group,
          est_run_start, est_run_end, est_adjacent, est_tlast, est_antennas, est_credit,
          est_scale_mant, est_scale_shift} = out_info;

  // noise samples of every antenna in use, with the token
  assign noise_valid = est_valid && out_sample;
  assign noise_cell = est_cell;
  assign noise_count = !out_sample ? 3'd0 :
                       (est_antennas == `KPD_CEQ_ANT_1) ? 3'd1 :
                       (est_antennas == `KPD_CEQ_ANT_2) ? 3'd2 : 3'd4;
  assign noise_close = est_valid && est_tlast;

endmodule
