// Node statistics of one path slot: reliability order, split costs and LLR sums
//
// While a node is decided, the slot's node LLRs stay in the result register.
// Each search cycle takes the least reliable remaining lane into the order
// table, so entry t is p_t from the t-th cycle on. Beside it, two adder trees
// sum the magnitudes of the negative and of the positive LLRs in two
// registered steps, for rate-0 penalties, and a third step holds the sums
// for the repetition costs.
`include "kpd_defs.vh"

module kpd_scl_slot #(
    parameter LANES = 32,
    parameter ORDER = 9
) (
    input  wire                           clk,
    input  wire [LANES*`KPD_CH_LLR_W-1:0] s_llr,
    input  wire [              LANES-1:0] s_node_mask,
    input  wire [              LANES-1:0] s_sum_mask,
    input  wire                           search_load,
    input  wire                           search_en,
    input  wire [                    3:0] search_index,
    input  wire [                    3:0] split,
    input  wire [                    3:0] next_split,
    input  wire                           is_rep,
    input  wire                           is_spc,
    output wire [              LANES-1:0] m_hard,
    output wire [      $clog2(LANES)-1:0] m_first_index,
    output wire [      `KPD_CH_LLR_W-2:0] m_first_mag,
    output wire [      `KPD_CH_LLR_W-2:0] m_second_mag,
    output wire [              LANES-1:0] m_flip,
    output wire [      `KPD_CH_LLR_W-1:0] m_cost_even,
    output wire [      `KPD_CH_LLR_W-1:0] m_cost_odd,
    output wire [          `KPD_PM_W-1:0] m_neg_sum,
    output wire [          `KPD_PM_W-1:0] m_neg_held,
    output wire [          `KPD_PM_W-1:0] m_pos_held
);

  localparam LLR_W = `KPD_CH_LLR_W;
  localparam MAG_W = LLR_W - 1;
  localparam INDEX_W = $clog2(LANES);
  localparam GROUPS = 4;
  localparam GROUP_LANES = LANES / GROUPS;
  localparam PART_W = MAG_W + $clog2(GROUP_LANES);
  localparam SUM_W = `KPD_PM_W;
  localparam COST_W = MAG_W + 1;

  wire [LANES*MAG_W-1:0] mag;
  wire [LANES*MAG_W-1:0] neg_mag;
  wire [LANES*MAG_W-1:0] pos_mag;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LLR_W-1:0] llr;
      wire [MAG_W-1:0] abs_llr;

      // LLRs stay above -128, so the magnitude fits seven bits
      assign llr = s_llr[lane*LLR_W+:LLR_W];
      assign abs_llr = llr[LLR_W-1] ? -llr[MAG_W-1:0] : llr[MAG_W-1:0];
      assign mag[lane*MAG_W+:MAG_W] = abs_llr;
      assign m_hard[lane] = llr[LLR_W-1] & s_node_mask[lane];
      assign neg_mag[lane*MAG_W+:MAG_W] = (llr[LLR_W-1] & s_sum_mask[lane]) ? abs_llr :
                                                                            {MAG_W{1'b0}};
      assign pos_mag[lane*MAG_W+:MAG_W] = (~llr[LLR_W-1] & s_sum_mask[lane]) ? abs_llr :
                                                                             {MAG_W{1'b0}};
    end
  endgenerate

  // reliability order
  reg  [        LANES-1:0] remain_reg;
  reg  [ORDER*INDEX_W-1:0] order_index_reg;
  reg  [  ORDER*MAG_W-1:0] order_mag_reg;
  wire [        LANES-1:0] search_mask;
  wire [        LANES-1:0] min_lane;
  wire [      INDEX_W-1:0] min_index;
  wire [        MAG_W-1:0] min_mag;

  // the node's lanes are loaded a cycle ahead of the first search
  assign search_mask = remain_reg;

  kpd_scl_min #(
      .LANES(LANES),
      .MAG_W(MAG_W)
  ) u_min (
      .s_mag  (mag),
      .s_mask (search_mask),
      .m_lane (min_lane),
      .m_index(min_index),
      .m_mag  (min_mag)
  );

  integer entry;
  always @(posedge clk) begin
    if (search_load) begin
      remain_reg <= s_node_mask;
    end else if (search_en) begin
      remain_reg <= search_mask & ~min_lane;
    end
    if (search_en) begin
      for (entry = 0; entry < ORDER; entry = entry + 1) begin
        if (search_index == entry[3:0]) begin
          order_index_reg[entry*INDEX_W+:INDEX_W] <= min_index;
          order_mag_reg[entry*MAG_W+:MAG_W] <= min_mag;
        end
      end
    end
  end

  assign m_first_index = order_index_reg[INDEX_W-1:0];
  assign m_first_mag   = order_mag_reg[MAG_W-1:0];
  assign m_second_mag  = order_mag_reg[MAG_W+:MAG_W];

  // order entries at the current split and the next
  reg  [INDEX_W-1:0] index_now;
  reg  [  MAG_W-1:0] mag_next;
  wire [INDEX_W-1:0] index_first;
  wire [  MAG_W-1:0] mag_first;

  assign index_first = order_index_reg[INDEX_W-1:0];
  assign mag_first   = order_mag_reg[MAG_W-1:0];

  always @* begin
    index_now = {INDEX_W{1'b0}};
    mag_next  = {MAG_W{1'b0}};
    for (entry = 0; entry < ORDER; entry = entry + 1) begin
      if (split == entry[3:0]) index_now = order_index_reg[entry*INDEX_W+:INDEX_W];
      if (next_split == entry[3:0]) mag_next = order_mag_reg[entry*MAG_W+:MAG_W];
    end
  end

  // flip pattern of this split, and the next split's cost for parity 0 and 1
  assign m_flip = is_rep ? s_node_mask : lane_bit(
      index_now
  ) | (is_spc ? lane_bit(
      index_first
  ) : {LANES{1'b0}});
  assign m_cost_even = {1'b0, mag_next} + (is_spc ? {1'b0, mag_first} : {COST_W{1'b0}});
  assign m_cost_odd = {1'b0, mag_next} - {1'b0, mag_first};

  function [LANES-1:0] lane_bit;
    input [INDEX_W-1:0] index;
    begin
      lane_bit = {{(LANES - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // sums, eight lanes a group, then the groups
  reg [GROUPS*PART_W-1:0] neg_part_reg;
  reg [GROUPS*PART_W-1:0] pos_part_reg;
  reg [GROUPS*PART_W-1:0] neg_part;
  reg [GROUPS*PART_W-1:0] pos_part;
  reg [SUM_W-1:0] neg_total;
  reg [SUM_W-1:0] pos_total;

  integer group;
  integer member;
  always @* begin
    neg_part = {(GROUPS * PART_W) {1'b0}};
    pos_part = {(GROUPS * PART_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP_LANES; member = member + 1) begin
        neg_part[group*PART_W+:PART_W] = neg_part[group*PART_W+:PART_W] +
            {{(PART_W - MAG_W) {1'b0}}, neg_mag[(group*GROUP_LANES+member)*MAG_W+:MAG_W]};
        pos_part[group*PART_W+:PART_W] = pos_part[group*PART_W+:PART_W] +
            {{(PART_W - MAG_W) {1'b0}}, pos_mag[(group*GROUP_LANES+member)*MAG_W+:MAG_W]};
      end
    end
  end

  always @(posedge clk) begin
    neg_part_reg <= neg_part;
    pos_part_reg <= pos_part;
  end

  always @* begin
    neg_total = {SUM_W{1'b0}};
    pos_total = {SUM_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      neg_total = neg_total + {{(SUM_W - PART_W) {1'b0}}, neg_part_reg[group*PART_W+:PART_W]};
      pos_total = pos_total + {{(SUM_W - PART_W) {1'b0}}, pos_part_reg[group*PART_W+:PART_W]};
    end
  end

  reg [SUM_W-1:0] neg_held_reg;
  reg [SUM_W-1:0] pos_held_reg;

  always @(posedge clk) begin
    neg_held_reg <= neg_total;
    pos_held_reg <= pos_total;
  end

  assign m_neg_sum  = neg_total;
  assign m_neg_held = neg_held_reg;
  assign m_pos_held = pos_held_reg;

endmodule
