// Descriptor pick and per-beat checks of kpd_ceq_in, two stages ahead of the framing stage
//
// The first beat of a run picks its descriptor, cell settings and LLR scale
// as it leaves the input register, so the run sees any copy that its own
// first beat triggered and every noise update before it. The next stage
// forms the PRB offset in the CORESET, the DMRS RB index and the bitmap read
// of the copy check, and the one after it the CORESET membership and the
// bundle start. Every stage keeps the run settings it needs and loads them
// with the run's first beat.
`include "kpd_ceq_defs.vh"

module kpd_ceq_in_check (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          s0_enable,
    input  wire [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active,
    input  wire [    `KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_active,
    input  wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SCALE_W-1:0] scale_mant,
    input  wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SHIFT_W-1:0] scale_shift,
    input  wire                                          s0_go,
    input  wire [               `KPD_CEQ_RE_TDATA_W-1:0] s0_data,
    input  wire [                   `KPD_CEQ_CELL_W-1:0] s0_cell,
    input  wire [                   `KPD_CEQ_SLOT_W-1:0] s0_slot,
    input  wire [                    `KPD_CEQ_SYM_W-1:0] s0_symbol,
    input  wire [                `KPD_CEQ_CORESET_W-1:0] s0_coreset,
    input  wire [                    `KPD_CEQ_PRB_W-1:0] s0_prb,
    input  wire [                  `KPD_CEQ_GROUP_W-1:0] s0_group,
    input  wire                                          s0_close,
    input  wire                                          s0_tlast,
    input  wire                                          s0_first,
    input  wire                                          s0_key_change,
    input  wire                                          s0_seq_ok,
    input  wire                                          s0_clear,
    output wire [                   `KPD_CEQ_CELL_W-1:0] map_read_cell,
    output wire [                    `KPD_CEQ_PRB_W-1:0] map_read_prb,
    input  wire                                          map_read_bit,
    output wire                                          f_valid,
    output wire [               `KPD_CEQ_RE_TDATA_W-1:0] f_data,
    output wire [                   `KPD_CEQ_CELL_W-1:0] f_cell,
    output wire [                   `KPD_CEQ_SLOT_W-1:0] f_slot,
    output wire [                    `KPD_CEQ_SYM_W-1:0] f_symbol,
    output wire [                    `KPD_CEQ_PRB_W-1:0] f_prb,
    output wire [                  `KPD_CEQ_GROUP_W-1:0] f_group,
    output wire                                          f_close,
    output wire                                          f_tlast,
    output wire                                          f_first,
    output wire                                          f_key_change,
    output wire                                          f_seq_ok,
    output wire                                          f_clear,
    output wire                                          f_member,
    output wire                                          f_copy,
    output wire                                          f_bundle_start,
    output wire [                     `KPD_CEQ_RB_W-1:0] f_rb,
    output wire                                          f_drop,
    output wire [                    `KPD_CEQ_NID_W-1:0] f_nid,
    output wire [                                   1:0] f_antennas,
    output wire [                                   1:0] f_width,
    output wire [                  `KPD_CEQ_SCALE_W-1:0] f_scale_mant,
    output wire [                  `KPD_CEQ_SHIFT_W-1:0] f_scale_shift
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CORESETS = `KPD_CEQ_CORESETS;
  localparam CELL_W = `KPD_CEQ_CELL_W;
  localparam SLOT_W = `KPD_CEQ_SLOT_W;
  localparam SYM_W = `KPD_CEQ_SYM_W;
  localparam PRB_W = `KPD_CEQ_PRB_W;
  localparam GROUP_W = `KPD_CEQ_GROUP_W;
  localparam DATA_W = `KPD_CEQ_RE_TDATA_W;
  localparam DESC_W = `KPD_CEQ_DESC_W;
  localparam CFG_W = `KPD_CEQ_CELL_CFG_W;
  localparam BITMAP_W = `KPD_CEQ_BITMAP_W;
  localparam NID_W = `KPD_CEQ_NID_W;
  localparam BWP_W = `KPD_CEQ_BWP_START_W;
  localparam RB_W = `KPD_CEQ_RB_W;
  localparam SCALE_W = `KPD_CEQ_SCALE_W;
  localparam SHIFT_W = `KPD_CEQ_SHIFT_W;
  localparam CELL_DESCS_W = CORESETS * DESC_W;
  localparam OFFSET_W = PRB_W + 1;
  localparam RB_GROUP = 6;
  localparam SPAN = BITMAP_W * RB_GROUP;
  localparam [PRB_W-1:0] PRB_LAST = `KPD_CEQ_NPRB - 1;
  localparam [OFFSET_W-1:0] SPAN_END = SPAN;
  localparam SPAN_READ = 1 << PRB_W;

  // bundle width codes
  localparam [1:0] BUNDLE_1 = 2'd0;
  localparam [1:0] BUNDLE_2 = 2'd1;
  localparam [1:0] BUNDLE_3 = 2'd2;
  localparam [1:0] BUNDLE_6 = 2'd3;

  // descriptor and cell settings of the input register's run
  reg     [CELL_DESCS_W-1:0] cell_descs;
  reg     [      DESC_W-1:0] desc_pick;
  // The unit uses only the enable and antenna fields of the cell settings.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [       CFG_W-1:0] cfg_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [     SCALE_W-1:0] mant_pick;
  reg     [     SHIFT_W-1:0] shift_pick;
  integer                    index;

  always @(*) begin
    cell_descs = {CELL_DESCS_W{1'b0}};
    cfg_pick   = {CFG_W{1'b0}};
    mant_pick  = {SCALE_W{1'b0}};
    shift_pick = {SHIFT_W{1'b0}};
    for (index = 0; index < CELLS; index = index + 1) begin
      if (s0_cell == index[CELL_W-1:0]) begin
        cell_descs = desc_active[index*CELL_DESCS_W+:CELL_DESCS_W];
        cfg_pick   = cell_active[index*CFG_W+:CFG_W];
        mant_pick  = scale_mant[index*SCALE_W+:SCALE_W];
        shift_pick = scale_shift[index*SHIFT_W+:SHIFT_W];
      end
    end
    desc_pick = {DESC_W{1'b0}};
    for (index = 0; index < CORESETS; index = index + 1) begin
      if (s0_coreset == index[`KPD_CEQ_CORESET_W-1:0]) begin
        desc_pick = cell_descs[index*DESC_W+:DESC_W];
      end
    end
  end

  // stage 1: run settings
  reg                r1_accept_reg;
  reg                r1_ref_reg;
  reg                r1_gran_reg;
  reg [         1:0] r1_width_reg;
  reg [         1:0] r1_duration_reg;
  reg [         1:0] r1_bundle_reg;
  reg [   NID_W-1:0] r1_nid_reg;
  reg [   BWP_W-1:0] r1_bwp_reg;
  reg [   PRB_W-1:0] r1_first_reg;
  reg [BITMAP_W-1:0] r1_bitmap_reg;
  reg [         1:0] r1_antennas_reg;
  reg [ SCALE_W-1:0] r1_mant_reg;
  reg [ SHIFT_W-1:0] r1_shift_reg;

  // stage 1: beat
  reg                s1_valid_reg;
  reg [  DATA_W-1:0] s1_data_reg;
  reg [  CELL_W-1:0] s1_cell_reg;
  reg [  SLOT_W-1:0] s1_slot_reg;
  reg [   SYM_W-1:0] s1_symbol_reg;
  reg [   PRB_W-1:0] s1_prb_reg;
  reg [ GROUP_W-1:0] s1_group_reg;
  reg                s1_close_reg;
  reg                s1_tlast_reg;
  reg                s1_first_reg;
  reg                s1_key_change_reg;
  reg                s1_seq_ok_reg;
  reg                s1_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_accept_reg <= 1'b0;
    end else if (s0_go && s0_first) begin
      r1_accept_reg <= s0_enable & cfg_pick[`KPD_CEQ_C_ENABLE] & desc_pick[`KPD_CEQ_D_VALID];
    end
  end

  always @(posedge clk) begin
    if (s0_go && s0_first) begin
      r1_ref_reg      <= desc_pick[`KPD_CEQ_D_REF];
      r1_gran_reg     <= desc_pick[`KPD_CEQ_D_GRAN];
      r1_width_reg    <= desc_pick[`KPD_CEQ_D_WIDTH];
      r1_duration_reg <= desc_pick[`KPD_CEQ_D_DUR];
      r1_bundle_reg   <= desc_pick[`KPD_CEQ_D_BUNDLE];
      r1_nid_reg      <= desc_pick[`KPD_CEQ_D_NID];
      r1_bwp_reg      <= desc_pick[`KPD_CEQ_D_BWP_START];
      r1_first_reg    <= desc_pick[`KPD_CEQ_D_FIRST_PRB];
      r1_bitmap_reg   <= desc_pick[`KPD_CEQ_D_BITMAP];
      r1_antennas_reg <= cfg_pick[`KPD_CEQ_C_ANTENNAS];
      r1_mant_reg     <= mant_pick;
      r1_shift_reg    <= shift_pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= s0_go;
  end

  always @(posedge clk) begin
    if (s0_go) begin
      s1_data_reg       <= s0_data;
      s1_cell_reg       <= s0_cell;
      s1_slot_reg       <= s0_slot;
      s1_symbol_reg     <= s0_symbol;
      s1_prb_reg        <= s0_prb;
      s1_group_reg      <= s0_group;
      s1_close_reg      <= s0_close;
      s1_tlast_reg      <= s0_tlast;
      s1_first_reg      <= s0_first;
      s1_key_change_reg <= s0_key_change;
      s1_seq_ok_reg     <= s0_seq_ok;
      s1_clear_reg      <= s0_clear;
    end
  end

  // stage 1: offset in the CORESET, RB index from common RB 0, bundle width
  wire [OFFSET_W-1:0] s1_offset = {1'b0, s1_prb_reg} - {1'b0, r1_first_reg};
  wire s1_in_span = ~s1_offset[OFFSET_W-1] & (s1_offset < SPAN_END) & (s1_prb_reg <= PRB_LAST);
  wire [RB_W-1:0] s1_rb_common = {1'b0, r1_bwp_reg} + {{(RB_W - PRB_W) {1'b0}}, s1_prb_reg};
  reg [1:0] s1_bundle_w;

  // w = L / D when D divides L, else 1
  always @(*) begin
    case (r1_bundle_reg)
      2'd0: s1_bundle_w = (r1_duration_reg[1]) ? BUNDLE_1 : BUNDLE_2;
      2'd1: s1_bundle_w = (r1_duration_reg[1]) ? BUNDLE_1 : BUNDLE_3;
      default: begin
        case (r1_duration_reg)
          2'd2:    s1_bundle_w = BUNDLE_3;
          2'd3:    s1_bundle_w = BUNDLE_2;
          default: s1_bundle_w = BUNDLE_6;
        endcase
      end
    endcase
  end

  assign map_read_cell = s1_cell_reg;
  assign map_read_prb  = s1_prb_reg;

  // stage 2: run settings
  reg                r2_drop_reg;
  reg                r2_ref_reg;
  reg                r2_gran_reg;
  reg [         1:0] r2_bundle_w_reg;
  reg [BITMAP_W-1:0] r2_bitmap_reg;
  reg [   NID_W-1:0] r2_nid_reg;
  reg [         1:0] r2_antennas_reg;
  reg [         1:0] r2_width_reg;
  reg [ SCALE_W-1:0] r2_mant_reg;
  reg [ SHIFT_W-1:0] r2_shift_reg;

  // stage 2: beat
  reg                s2_valid_reg;
  reg [  DATA_W-1:0] s2_data_reg;
  reg [  CELL_W-1:0] s2_cell_reg;
  reg [  SLOT_W-1:0] s2_slot_reg;
  reg [   SYM_W-1:0] s2_symbol_reg;
  reg [   PRB_W-1:0] s2_prb_reg;
  reg [ GROUP_W-1:0] s2_group_reg;
  reg                s2_close_reg;
  reg                s2_tlast_reg;
  reg                s2_first_reg;
  reg                s2_key_change_reg;
  reg                s2_seq_ok_reg;
  reg                s2_clear_reg;
  reg [   PRB_W-1:0] s2_offset_reg;
  reg                s2_in_span_reg;
  reg [    RB_W-1:0] s2_rb_common_reg;
  reg                s2_copy_reg;

  always @(posedge clk) begin
    if (!rst_n) r2_drop_reg <= 1'b1;
    else if (s1_valid_reg && s1_first_reg) r2_drop_reg <= ~r1_accept_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg && s1_first_reg) begin
      r2_ref_reg      <= r1_ref_reg;
      r2_gran_reg     <= r1_gran_reg;
      r2_bundle_w_reg <= s1_bundle_w;
      r2_bitmap_reg   <= r1_bitmap_reg;
      r2_nid_reg      <= r1_nid_reg;
      r2_antennas_reg <= r1_antennas_reg;
      r2_width_reg    <= r1_width_reg;
      r2_mant_reg     <= r1_mant_reg;
      r2_shift_reg    <= r1_shift_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_data_reg       <= s1_data_reg;
      s2_cell_reg       <= s1_cell_reg;
      s2_slot_reg       <= s1_slot_reg;
      s2_symbol_reg     <= s1_symbol_reg;
      s2_prb_reg        <= s1_prb_reg;
      s2_group_reg      <= s1_group_reg;
      s2_close_reg      <= s1_close_reg;
      s2_tlast_reg      <= s1_tlast_reg;
      s2_first_reg      <= s1_first_reg;
      s2_key_change_reg <= s1_key_change_reg;
      s2_seq_ok_reg     <= s1_seq_ok_reg;
      s2_clear_reg      <= s1_clear_reg;
      s2_offset_reg     <= s1_offset[PRB_W-1:0];
      s2_in_span_reg    <= s1_in_span;
      s2_rb_common_reg  <= s1_rb_common;
      s2_copy_reg       <= map_read_bit;
    end
  end

  // stage 2: membership through the bitmap spread to one bit per RB of the span
  // The spread map is padded with zeros to every offset value, so a read
  // past the span gives a defined clear bit.
  wire [SPAN_READ-1:0] span_map;

  assign span_map[SPAN_READ-1:SPAN] = {(SPAN_READ - SPAN) {1'b0}};

  genvar rb;
  generate
    for (rb = 0; rb < SPAN; rb = rb + 1) begin : g_span
      assign span_map[rb] = r2_bitmap_reg[rb/RB_GROUP];
    end
  endgenerate

  wire s2_member = s2_in_span_reg & span_map[s2_offset_reg];

  // bundles are counted from the CORESET's first RB
  wire s2_even = ~s2_offset_reg[0];
  wire s2_third = mod3_zero(s2_offset_reg);
  reg  s2_bundle_start;

  always @(*) begin
    case (r2_bundle_w_reg)
      BUNDLE_1: s2_bundle_start = 1'b1;
      BUNDLE_2: s2_bundle_start = s2_even;
      BUNDLE_3: s2_bundle_start = s2_third;
      default:  s2_bundle_start = s2_even & s2_third;
    endcase
    if (r2_gran_reg == `KPD_CEQ_GRAN_CONTIGUOUS) s2_bundle_start = 1'b0;
  end

  wire [RB_W-1:0] s2_rb = (r2_ref_reg == `KPD_CEQ_REF_CORESET) ?
      {{(RB_W - PRB_W) {1'b0}}, s2_offset_reg} : s2_rb_common_reg;

  // 2^(2k) = 1 and 2^(2k+1) = 2 modulo 3
  function mod3_zero;
    input [PRB_W-1:0] value;
    reg     [3:0] weight;
    integer       bit_index;
    begin
      weight = 4'd0;
      for (bit_index = 0; bit_index < PRB_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) weight = weight + ((bit_index % 2 == 0) ? 4'd1 : 4'd2);
      end
      mod3_zero = (weight == 4'd0) | (weight == 4'd3) | (weight == 4'd6) | (weight == 4'd9) |
          (weight == 4'd12);
    end
  endfunction

  // framing stage: run settings
  reg               r3_drop_reg;
  reg [  NID_W-1:0] r3_nid_reg;
  reg [        1:0] r3_antennas_reg;
  reg [        1:0] r3_width_reg;
  reg [SCALE_W-1:0] r3_mant_reg;
  reg [SHIFT_W-1:0] r3_shift_reg;

  // framing stage: beat
  reg               f_valid_reg;
  reg [ DATA_W-1:0] f_data_reg;
  reg [ CELL_W-1:0] f_cell_reg;
  reg [ SLOT_W-1:0] f_slot_reg;
  reg [  SYM_W-1:0] f_symbol_reg;
  reg [  PRB_W-1:0] f_prb_reg;
  reg [GROUP_W-1:0] f_group_reg;
  reg               f_close_reg;
  reg               f_tlast_reg;
  reg               f_first_reg;
  reg               f_key_change_reg;
  reg               f_seq_ok_reg;
  reg               f_clear_reg;
  reg               f_member_reg;
  reg               f_copy_reg;
  reg               f_bundle_start_reg;
  reg [   RB_W-1:0] f_rb_reg;

  always @(posedge clk) begin
    if (!rst_n) r3_drop_reg <= 1'b1;
    else if (s2_valid_reg && s2_first_reg) r3_drop_reg <= r2_drop_reg;
  end

  always @(posedge clk) begin
    if (s2_valid_reg && s2_first_reg) begin
      r3_nid_reg      <= r2_nid_reg;
      r3_antennas_reg <= r2_antennas_reg;
      r3_width_reg    <= r2_width_reg;
      r3_mant_reg     <= r2_mant_reg;
      r3_shift_reg    <= r2_shift_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) f_valid_reg <= 1'b0;
    else f_valid_reg <= s2_valid_reg;
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      f_data_reg         <= s2_data_reg;
      f_cell_reg         <= s2_cell_reg;
      f_slot_reg         <= s2_slot_reg;
      f_symbol_reg       <= s2_symbol_reg;
      f_prb_reg          <= s2_prb_reg;
      f_group_reg        <= s2_group_reg;
      f_close_reg        <= s2_close_reg;
      f_tlast_reg        <= s2_tlast_reg;
      f_first_reg        <= s2_first_reg;
      f_key_change_reg   <= s2_key_change_reg;
      f_seq_ok_reg       <= s2_seq_ok_reg;
      f_clear_reg        <= s2_clear_reg;
      f_member_reg       <= s2_member;
      f_copy_reg         <= s2_copy_reg;
      f_bundle_start_reg <= s2_bundle_start;
      f_rb_reg           <= s2_rb;
    end
  end

  assign f_valid        = f_valid_reg;
  assign f_data         = f_data_reg;
  assign f_cell         = f_cell_reg;
  assign f_slot         = f_slot_reg;
  assign f_symbol       = f_symbol_reg;
  assign f_prb          = f_prb_reg;
  assign f_group        = f_group_reg;
  assign f_close        = f_close_reg;
  assign f_tlast        = f_tlast_reg;
  assign f_first        = f_first_reg;
  assign f_key_change   = f_key_change_reg;
  assign f_seq_ok       = f_seq_ok_reg;
  assign f_clear        = f_clear_reg;
  assign f_member       = f_member_reg;
  assign f_copy         = f_copy_reg;
  assign f_bundle_start = f_bundle_start_reg;
  assign f_rb           = f_rb_reg;
  assign f_drop         = r3_drop_reg;
  assign f_nid          = r3_nid_reg;
  assign f_antennas     = r3_antennas_reg;
  assign f_width        = r3_width_reg;
  assign f_scale_mant   = r3_mant_reg;
  assign f_scale_shift  = r3_shift_reg;

endmodule
