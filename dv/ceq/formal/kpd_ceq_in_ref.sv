// Reference of the input framing for the proofs: runs, whole PRBs, copies and credits
//
// It follows every beat that kpd_ceq_in takes, within the reduced stream of
// the proofs (cells 0 and 1, slots and symbols 0 and 1, CORESETs 0 and 1,
// PRBs 0 to 7), and says which beats make a released PRB or a close marker
// and how many credits kpd_ceq_in still holds. A beat reserves its credits
// when it is taken at the port and is judged when it leaves the input
// register, because a run's first beat can wait there.
module kpd_ceq_in_ref #(
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    // beat taken at the port
    input wire reserve,
    input wire reserve_tlast,

    // the same beat leaving the input register
    input wire             take,
    input wire             beat_cell,
    input wire             beat_slot,
    input wire             beat_symbol,
    input wire             beat_coreset,
    input wire [      2:0] beat_prb,
    input wire [      1:0] beat_group,
    input wire             beat_run_end,
    input wire             beat_tlast,
    input wire [TAG_W-1:0] beat_tag,

    // constant settings, two cells and two CORESETs a cell
    input wire       ctrl_enable,
    input wire [1:0] cell_enable,
    input wire [3:0] desc_valid,
    input wire [3:0] desc_first_0,
    input wire [3:0] desc_first_1,
    input wire [3:0] desc_first_2,
    input wire [3:0] desc_first_3,
    input wire [7:0] desc_bitmap,

    // tokens leaving kpd_ceq_in
    input wire       grp_valid,
    input wire       grp_marker,
    input wire [1:0] grp_group,
    input wire [1:0] grp_credit,

    // item made by this beat
    output reg                release_prb,
    output reg                release_marker,
    output wire [        3:0] item_zero_prb,
    output wire [3*TAG_W-1:0] item_tags,

    // held by kpd_ceq_in
    output reg  [3:0] items,
    output reg  [7:0] owed,
    output reg  [2:0] returned,
    output wire       run_open,
    output wire       prb_open
);

  localparam PRBS = 8;

  // open run
  reg                open_reg;
  reg  [        3:0] key_reg;
  reg                drop_reg;
  reg                broken_reg;
  reg                has_prev_reg;
  reg  [        2:0] prev_prb_reg;

  // PRB in progress
  reg                prb_open_reg;
  reg  [        2:0] prb_reg;
  reg  [        1:0] prb_group_reg;
  reg  [2*TAG_W-1:0] prb_tags_reg;

  // PRBs sent in the current symbol of each cell
  reg  [ 2*PRBS-1:0] bitmap_reg;
  reg  [        1:0] bitmap_slot_reg;
  reg  [        1:0] bitmap_symbol_reg;

  wire [        3:0] beat_key = {beat_coreset, beat_symbol, beat_slot, beat_cell};
  wire [        1:0] beat_desc = {beat_cell, beat_coreset};
  wire [        1:0] open_groups = prb_open_reg ? prb_group_reg + 2'd1 : 2'd0;

  reg  [        3:0] first;
  always @(*) begin
    case (beat_desc)
      2'd0: first = desc_first_0;
      2'd1: first = desc_first_1;
      2'd2: first = desc_first_2;
      default: first = desc_first_3;
    endcase
  end

  // run start, drop and framing of the beat
  wire starting = ~open_reg | (beat_key != key_reg);
  wire key_change = open_reg & (beat_key != key_reg);
  wire cur_drop = starting ? ~(ctrl_enable & cell_enable[beat_cell] & desc_valid[beat_desc]) :
      drop_reg;
  wire cur_live = ~cur_drop & (starting | ~broken_reg);
  wire cur_has_prev = ~starting & has_prev_reg;
  wire cur_prb_open = ~starting & prb_open_reg;

  wire [3:0] offset = {1'b0, beat_prb} - first;
  wire in_coreset = ({1'b0, beat_prb} >= first) & desc_bitmap[2*beat_desc+(offset>=4'd6)];
  wire expected = cur_prb_open ?
      (beat_group == prb_group_reg + 2'd1) & (beat_prb == prb_reg) :
      (beat_group == 2'd0) & (~cur_has_prev | (beat_prb > prev_prb_reg)) & in_coreset;
  wire framing_ok = expected & ~(beat_run_end & (beat_group != 2'd2));
  wire whole = cur_live & framing_ok & (beat_group == 2'd2);

  wire bitmap_clear = starting &
      ((bitmap_slot_reg[beat_cell] != beat_slot) | (bitmap_symbol_reg[beat_cell] != beat_symbol));
  wire [PRBS-1:0] cell_bits = bitmap_clear ? {PRBS{1'b0}} : bitmap_reg[beat_cell*PRBS+:PRBS];
  wire copy = whole & cell_bits[beat_prb];

  // lowest PRB of the cell not yet sent, 8 when PRBs 0 to 7 are all sent
  reg [3:0] zero_prb;
  integer bit_index;
  always @(*) begin
    zero_prb = 4'd8;
    for (bit_index = PRBS - 1; bit_index >= 0; bit_index = bit_index - 1)
    if (!cell_bits[bit_index]) zero_prb = 4'(bit_index);
  end

  assign item_zero_prb = zero_prb;
  assign item_tags = {beat_tag, prb_tags_reg};
  assign run_open = open_reg;
  assign prb_open = prb_open_reg;

  wire token_start = grp_valid & (grp_marker | (grp_group == 2'd0));
  wire item_done = grp_valid & (grp_marker | (grp_group == 2'd2));

  // credits returned by this beat
  always @(*) begin
    release_prb = take & whole & ~copy;
    release_marker = take & beat_tlast & ~release_prb;
    returned = 3'd0;
    if (take) begin
      if (key_change | (cur_live & ~framing_ok)) returned = {1'b0, open_groups};
      if (~cur_live | ~framing_ok) returned = returned + (beat_tlast ? 3'd0 : 3'd1);
      if (copy) returned = beat_tlast ? 3'd2 : 3'd3;
    end
  end

  // pending items and held credits
  always @(posedge clk) begin
    if (!rst_n) begin
      items <= 4'd0;
      owed  <= 8'd0;
    end else begin
      items <= items + (release_prb | release_marker) - item_done;
      owed <= owed + (reserve ? (reserve_tlast ? 2'd2 : 2'd1) : 2'd0) - returned - (grp_valid ? grp_credit : 2'd0);
    end
  end

  // run and PRB state
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      key_reg <= 4'd0;
      drop_reg <= 1'b0;
      broken_reg <= 1'b0;
      has_prev_reg <= 1'b0;
      prev_prb_reg <= 3'd0;
      prb_open_reg <= 1'b0;
      prb_reg <= 3'd0;
      prb_group_reg <= 2'd0;
      prb_tags_reg <= {2 * TAG_W{1'b0}};
      bitmap_reg <= {2 * PRBS{1'b0}};
      bitmap_slot_reg <= 2'd0;
      bitmap_symbol_reg <= 2'd0;
    end else if (take) begin
      open_reg <= ~beat_run_end;
      key_reg <= beat_key;
      drop_reg <= cur_drop;
      broken_reg <= ~cur_drop & ((~starting & broken_reg) | ~framing_ok);
      has_prev_reg <= cur_has_prev | whole;
      if (whole) prev_prb_reg <= beat_prb;
      prb_open_reg <= cur_live & framing_ok & (beat_group != 2'd2) & ~beat_run_end;
      prb_reg <= beat_prb;
      prb_group_reg <= beat_group;
      if (beat_group == 2'd0) prb_tags_reg[0+:TAG_W] <= beat_tag;
      if (beat_group == 2'd1) prb_tags_reg[TAG_W+:TAG_W] <= beat_tag;

      if (starting) begin
        bitmap_slot_reg[beat_cell]   <= beat_slot;
        bitmap_symbol_reg[beat_cell] <= beat_symbol;
      end
      if (beat_tlast) bitmap_reg[beat_cell*PRBS+:PRBS] <= {PRBS{1'b0}};
      else if (release_prb) bitmap_reg[beat_cell*PRBS+:PRBS] <= cell_bits | (8'd1 << beat_prb);
      else bitmap_reg[beat_cell*PRBS+:PRBS] <= cell_bits;
    end
  end

endmodule
