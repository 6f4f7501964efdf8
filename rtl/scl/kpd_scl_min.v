// Least reliable remaining position of one path's node LLRs
//
// The lanes are ranked in two rounds of all-pairs comparisons, first inside
// groups of four lanes and then among the group winners, so the search takes
// two comparator delays instead of five. An entry beats every later entry it
// is not larger than and every earlier entry it is smaller than, so equal
// magnitudes go to the lower lane. Masked lanes sort after every real
// magnitude.
`include "kpd_defs.vh"

module kpd_scl_min #(
    parameter LANES = 32,
    parameter MAG_W = 7
) (
    input  wire [  LANES*MAG_W-1:0] s_mag,
    input  wire [        LANES-1:0] s_mask,
    output wire [        LANES-1:0] m_lane,
    output wire [$clog2(LANES)-1:0] m_index,
    output wire [        MAG_W-1:0] m_mag
);

  localparam INDEX_W = $clog2(LANES);
  localparam KEY_W = MAG_W + 1;
  localparam GROUP = 4;
  localparam MEMBER_W = 2;
  localparam GROUPS = LANES / GROUP;
  localparam GROUP_W = INDEX_W - MEMBER_W;

  wire [    LANES*KEY_W-1:0] key;
  wire [          LANES-1:0] member_win;
  wire [   GROUPS*KEY_W-1:0] group_key;
  wire [GROUPS*MEMBER_W-1:0] group_member;
  wire [  GROUPS*GROUPS-1:0] group_beats;
  wire [         GROUPS-1:0] group_win;

  genvar lane;
  genvar group;
  genvar first;
  genvar second;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_key
      assign key[lane*KEY_W+:KEY_W] = {~s_mask[lane], s_mag[lane*MAG_W+:MAG_W]};
    end

    // first round, inside each group
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire    [GROUP*GROUP-1:0] beats;
      reg     [      KEY_W-1:0] best_key;
      reg     [   MEMBER_W-1:0] best_member;
      integer                   member;

      for (first = 0; first < GROUP; first = first + 1) begin : g_first
        for (second = 0; second < GROUP; second = second + 1) begin : g_second
          if (first < second) begin : g_lower
            assign beats[first*GROUP+second] =
                key[(group*GROUP+first)*KEY_W+:KEY_W] <= key[(group*GROUP+second)*KEY_W+:KEY_W];
          end else if (first > second) begin : g_higher
            assign beats[first*GROUP+second] = ~beats[second*GROUP+first];
          end else begin : g_self
            assign beats[first*GROUP+second] = 1'b1;
          end
        end
        assign member_win[group*GROUP+first] = &beats[first*GROUP+:GROUP];
      end

      always @* begin
        best_key = {KEY_W{1'b0}};
        best_member = {MEMBER_W{1'b0}};
        for (member = 0; member < GROUP; member = member + 1) begin
          if (member_win[group*GROUP+member]) begin
            best_key = best_key | key[(group*GROUP+member)*KEY_W+:KEY_W];
            best_member = best_member | member[MEMBER_W-1:0];
          end
        end
      end

      assign group_key[group*KEY_W+:KEY_W] = best_key;
      assign group_member[group*MEMBER_W+:MEMBER_W] = best_member;
    end

    // second round, among the group winners
    for (first = 0; first < GROUPS; first = first + 1) begin : g_round
      for (second = 0; second < GROUPS; second = second + 1) begin : g_other
        if (first < second) begin : g_lower
          assign group_beats[first*GROUPS+second] =
              group_key[first*KEY_W+:KEY_W] <= group_key[second*KEY_W+:KEY_W];
        end else if (first > second) begin : g_higher
          assign group_beats[first*GROUPS+second] = ~group_beats[second*GROUPS+first];
        end else begin : g_self
          assign group_beats[first*GROUPS+second] = 1'b1;
        end
      end
      assign group_win[first] = &group_beats[first*GROUPS+:GROUPS];
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign m_lane[lane] = member_win[lane] & group_win[lane/GROUP];
    end
  endgenerate

  // winner's index and magnitude
  integer                winner;
  reg     [   MAG_W-1:0] win_mag;
  reg     [ GROUP_W-1:0] win_group;
  reg     [MEMBER_W-1:0] win_member;
  always @* begin
    win_mag = {MAG_W{1'b0}};
    win_group = {GROUP_W{1'b0}};
    win_member = {MEMBER_W{1'b0}};
    for (winner = 0; winner < GROUPS; winner = winner + 1) begin
      if (group_win[winner]) begin
        win_mag = win_mag | group_key[winner*KEY_W+:MAG_W];
        win_group = win_group | winner[GROUP_W-1:0];
        win_member = win_member | group_member[winner*MEMBER_W+:MEMBER_W];
      end
    end
  end

  assign m_index = {win_group, win_member};
  assign m_mag   = win_mag;

endmodule
