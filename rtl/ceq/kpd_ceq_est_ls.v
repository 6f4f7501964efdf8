// DMRS alignment and LS estimate of the estimator
//
// Tokens wait in a fixed delay line of the DMRS latency, so group 0 of a PRB
// leaves it in the cycle its ref bits arrive. Groups 1 and 2 follow in the
// next two cycles and take the bits held from that cycle. The LS estimate of
// the DMRS RE of every antenna is formed here, and the token goes straight
// into the in-order queue.
`include "kpd_ceq_defs.vh"

module kpd_ceq_est_ls #(
    parameter INFO_W = 34
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       grp_valid,
    input  wire                                       grp_marker,
    input  wire                                       grp_unit_start,
    input  wire                                       grp_unit_end,
    input  wire [                                1:0] grp_width,
    input  wire [                                1:0] grp_antennas,
    input  wire [               `KPD_CEQ_GROUP_W-1:0] grp_group,
    input  wire [            `KPD_CEQ_RE_TDATA_W-1:0] grp_data,
    input  wire [                         INFO_W-1:0] grp_info,
    input  wire                                       ref_valid,
    input  wire [              `KPD_CEQ_REF_BITS-1:0] ref_bits,
    output wire                                       ls_valid,
    output wire                                       ls_marker,
    output wire                                       ls_unit_start,
    output wire                                       ls_unit_end,
    output wire [                                1:0] ls_width,
    output wire [                         INFO_W-1:0] ls_info,
    output wire [`KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] ls_dmrs,
    output wire [             `KPD_CEQ_PAYLOAD_W-1:0] ls_payload
);

  localparam DELAY = `KPD_CEQ_DMRS_LATENCY;
  localparam ANTENNAS = `KPD_CEQ_ANTENNAS;
  localparam LS_LANES = ANTENNAS;
  localparam LANE_W = `KPD_CEQ_RE_W;
  localparam SAMPLE_W = `KPD_CEQ_SAMPLE_W;
  localparam PAYLOAD_RES = `KPD_CEQ_PAYLOAD_RES;
  localparam DMRS_RE = 1;
  localparam SIDE_W = 1 + 1 + 1 + 2 + `KPD_CEQ_GROUP_W + INFO_W;
  localparam DATA_W = `KPD_CEQ_RE_TDATA_W;
  localparam V_W = SAMPLE_W + 2;

  function [SAMPLE_W-1:0] sat_ls;
    input [V_W-1:0] value;
    begin
      if (!value[V_W-1] && value[V_W-2:SAMPLE_W-1] != {(V_W - SAMPLE_W) {1'b0}})
        sat_ls = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      else if (value[V_W-1] && value[V_W-2:SAMPLE_W-1] != {(V_W - SAMPLE_W) {1'b1}})
        sat_ls = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      else sat_ls = value[SAMPLE_W-1:0];
    end
  endfunction

  // antenna lanes in use, and the data with the others cleared
  reg     [         ANTENNAS-1:0] antenna_used;
  wire    [           DATA_W-1:0] data_used;

  // delay line, index 0 is the input
  wire    [              DELAY:0] delay_valid;
  wire    [           SIDE_W-1:0] delay_side     [0:DELAY];
  wire    [           DATA_W-1:0] delay_data     [0:DELAY];

  // aligned token
  wire                            out_marker;
  wire                            out_unit_start;
  wire                            out_unit_end;
  wire    [                  1:0] out_width;
  wire    [ `KPD_CEQ_GROUP_W-1:0] out_group;
  wire    [           INFO_W-1:0] out_info;
  reg     [`KPD_CEQ_REF_BITS-1:0] ref_hold_reg;
  wire    [`KPD_CEQ_REF_BITS-1:0] ref_now;
  reg                             sign_i;
  reg                             sign_q;

  integer                         antenna;

  always @* begin
    case (grp_antennas)
      `KPD_CEQ_ANT_1: antenna_used = 4'b0001;
      `KPD_CEQ_ANT_2: antenna_used = 4'b0011;
      default:        antenna_used = 4'b1111;
    endcase
    if (grp_marker) antenna_used = {ANTENNAS{1'b0}};
  end

  genvar lane;
  generate
    for (lane = 0; lane < ANTENNAS * `KPD_CEQ_GROUP_RES; lane = lane + 1) begin : g_used
      assign data_used[LANE_W*lane+:LANE_W] =
          antenna_used[lane/`KPD_CEQ_GROUP_RES] ? grp_data[LANE_W*lane+:LANE_W] : {LANE_W{1'b0}};
    end
  endgenerate

  assign delay_valid[0] = grp_valid;
  assign delay_side[0] = {grp_marker, grp_unit_start, grp_unit_end, grp_width, grp_group, grp_info};
  assign delay_data[0] = data_used;

  genvar stage;
  generate
    for (stage = 0; stage < DELAY; stage = stage + 1) begin : g_delay
      reg              valid_reg;
      reg [SIDE_W-1:0] side_reg;
      reg [DATA_W-1:0] data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= delay_valid[stage];
        end
      end

      // data only moves with a token, to save power on idle cycles
      always @(posedge clk) begin
        if (delay_valid[stage]) begin
          side_reg <= delay_side[stage];
          data_reg <= delay_data[stage];
        end
      end

      assign delay_valid[stage+1] = valid_reg;
      assign delay_side[stage+1]  = side_reg;
      assign delay_data[stage+1]  = data_reg;
    end
  endgenerate

  assign {out_marker, out_unit_start, out_unit_end, out_width, out_group, out_info} =
      delay_side[DELAY];

  // ref bits: group 0 meets them, groups 1 and 2 take the held copy
  always @(posedge clk) begin
    if (ref_valid) ref_hold_reg <= ref_bits;
  end

  assign ref_now = (out_group == 2'd0) ? ref_bits : ref_hold_reg;

  always @* begin
    case (out_group)
      2'd1: begin
        sign_i = ref_now[2];
        sign_q = ref_now[3];
      end
      2'd2: begin
        sign_i = ref_now[4];
        sign_q = ref_now[5];
      end
      default: begin
        sign_i = ref_now[0];
        sign_q = ref_now[1];
      end
    endcase
  end

  // LS: v = y conj(r) sqrt(2), kept as round(v / 2)
  reg signed [            V_W-1:0] y_i;
  reg signed [            V_W-1:0] y_q;
  reg signed [            V_W-1:0] v_i;
  reg signed [            V_W-1:0] v_q;
  reg        [LS_LANES*LANE_W-1:0] ls_lanes;

  always @* begin
    ls_lanes = {(LS_LANES * LANE_W) {1'b0}};
    for (antenna = 0; antenna < ANTENNAS; antenna = antenna + 1) begin
      y_i = {
        {2{delay_data[DELAY][LANE_W*(4*antenna+DMRS_RE)+SAMPLE_W-1]}},
        delay_data[DELAY][LANE_W*(4*antenna+DMRS_RE)+:SAMPLE_W]
      };
      y_q = {
        {2{delay_data[DELAY][LANE_W*(4*antenna+DMRS_RE)+LANE_W-1]}},
        delay_data[DELAY][LANE_W*(4*antenna+DMRS_RE)+SAMPLE_W+:SAMPLE_W]
      };
      v_i = (sign_i ? -y_i : y_i) + (sign_q ? -y_q : y_q) + 1;
      v_q = (sign_i ? -y_q : y_q) + (sign_q ? y_i : -y_i) + 1;
      ls_lanes[LANE_W*antenna+:SAMPLE_W] = sat_ls(v_i >>> 1);
      ls_lanes[LANE_W*antenna+SAMPLE_W+:SAMPLE_W] = sat_ls(v_q >>> 1);
    end
  end

  // payload REs 0, 2 and 3 of antenna a at lanes 3a to 3a + 2
  generate
    for (lane = 0; lane < ANTENNAS * PAYLOAD_RES; lane = lane + 1) begin : g_payload
      localparam RE = (lane % PAYLOAD_RES == 0) ? 0 : (lane % PAYLOAD_RES) + 1;
      assign ls_payload[LANE_W*lane+:LANE_W] =
          delay_data[DELAY][LANE_W*(`KPD_CEQ_GROUP_RES*(lane/PAYLOAD_RES)+RE)+:LANE_W];
    end
  endgenerate

  assign ls_valid      = delay_valid[DELAY];
  assign ls_marker     = out_marker;
  assign ls_unit_start = out_unit_start;
  assign ls_unit_end   = out_unit_end;
  assign ls_width      = out_width;
  assign ls_info       = out_info;
  assign ls_dmrs       = ls_lanes;

endmodule
