// Ring and token sequencer of kpd_ceq_in against its M42 copy, sharing every input
`include "kpd_ceq_defs.vh"

module M42_miter (
    input wire clk,
    input wire rst_n,
    input wire ring_write,
    input wire [1:0] ring_unwind,
    input wire [`KPD_CEQ_RE_TDATA_W-1:0] ring_data,
    input wire head_valid,
    input wire head_marker,
    input wire head_zero_valid,
    input wire [`KPD_CEQ_CELL_W-1:0] head_cell,
    input wire [`KPD_CEQ_SLOT_W-1:0] head_slot,
    input wire [`KPD_CEQ_SYM_W-1:0] head_symbol,
    input wire [`KPD_CEQ_PRB_W-1:0] head_prb,
    input wire head_run_start,
    input wire head_unit_start,
    input wire head_unit_end,
    input wire head_run_end,
    input wire head_adjacent,
    input wire head_tlast,
    input wire [1:0] head_antennas,
    input wire [1:0] head_width,
    input wire [`KPD_CEQ_SCALE_W-1:0] head_scale_mant,
    input wire [`KPD_CEQ_SHIFT_W-1:0] head_scale_shift,
    input wire [`KPD_CEQ_NID_W-1:0] head_nid,
    input wire [`KPD_CEQ_RB_W-1:0] head_rb
);

  localparam RING_W = 4;
  localparam DEPTH = 1 << RING_W;

  // outputs of both copies
  wire gold_head_pop;
  wire gold_grp_valid;
  wire gold_grp_marker;
  wire gold_grp_zero_valid;
  wire [`KPD_CEQ_CELL_W-1:0] gold_grp_cell;
  wire [`KPD_CEQ_SLOT_W-1:0] gold_grp_slot;
  wire [`KPD_CEQ_SYM_W-1:0] gold_grp_symbol;
  wire [`KPD_CEQ_PRB_W-1:0] gold_grp_prb;
  wire [`KPD_CEQ_GROUP_W-1:0] gold_grp_group;
  wire [`KPD_CEQ_RE_TDATA_W-1:0] gold_grp_data;
  wire gold_grp_run_start;
  wire gold_grp_unit_start;
  wire gold_grp_unit_end;
  wire gold_grp_run_end;
  wire gold_grp_adjacent;
  wire gold_grp_tlast;
  wire [1:0] gold_grp_antennas;
  wire [1:0] gold_grp_width;
  wire [`KPD_CEQ_SCALE_W-1:0] gold_grp_scale_mant;
  wire [`KPD_CEQ_SHIFT_W-1:0] gold_grp_scale_shift;
  wire [`KPD_CEQ_CREDIT_W-1:0] gold_grp_credit;
  wire gold_dmrs_req_valid;
  wire [`KPD_CEQ_SLOT_W-1:0] gold_dmrs_req_slot;
  wire [`KPD_CEQ_SYM_W-1:0] gold_dmrs_req_symbol;
  wire [`KPD_CEQ_NID_W-1:0] gold_dmrs_req_nid;
  wire [`KPD_CEQ_RB_W-1:0] gold_dmrs_req_rb;
  wire mutant_head_pop;
  wire mutant_grp_valid;
  wire mutant_grp_marker;
  wire mutant_grp_zero_valid;
  wire [`KPD_CEQ_CELL_W-1:0] mutant_grp_cell;
  wire [`KPD_CEQ_SLOT_W-1:0] mutant_grp_slot;
  wire [`KPD_CEQ_SYM_W-1:0] mutant_grp_symbol;
  wire [`KPD_CEQ_PRB_W-1:0] mutant_grp_prb;
  wire [`KPD_CEQ_GROUP_W-1:0] mutant_grp_group;
  wire [`KPD_CEQ_RE_TDATA_W-1:0] mutant_grp_data;
  wire mutant_grp_run_start;
  wire mutant_grp_unit_start;
  wire mutant_grp_unit_end;
  wire mutant_grp_run_end;
  wire mutant_grp_adjacent;
  wire mutant_grp_tlast;
  wire [1:0] mutant_grp_antennas;
  wire [1:0] mutant_grp_width;
  wire [`KPD_CEQ_SCALE_W-1:0] mutant_grp_scale_mant;
  wire [`KPD_CEQ_SHIFT_W-1:0] mutant_grp_scale_shift;
  wire [`KPD_CEQ_CREDIT_W-1:0] mutant_grp_credit;
  wire mutant_dmrs_req_valid;
  wire [`KPD_CEQ_SLOT_W-1:0] mutant_dmrs_req_slot;
  wire [`KPD_CEQ_SYM_W-1:0] mutant_dmrs_req_symbol;
  wire [`KPD_CEQ_NID_W-1:0] mutant_dmrs_req_nid;
  wire [`KPD_CEQ_RB_W-1:0] mutant_dmrs_req_rb;

  kpd_ceq_in_out #(
      .RING_W(RING_W)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_write      (ring_write),
      .ring_unwind     (ring_unwind),
      .ring_data       (ring_data),
      .head_valid      (head_valid),
      .head_pop        (gold_head_pop),
      .head_marker     (head_marker),
      .head_zero_valid (head_zero_valid),
      .head_cell       (head_cell),
      .head_slot       (head_slot),
      .head_symbol     (head_symbol),
      .head_prb        (head_prb),
      .head_run_start  (head_run_start),
      .head_unit_start (head_unit_start),
      .head_unit_end   (head_unit_end),
      .head_run_end    (head_run_end),
      .head_adjacent   (head_adjacent),
      .head_tlast      (head_tlast),
      .head_antennas   (head_antennas),
      .head_width      (head_width),
      .head_scale_mant (head_scale_mant),
      .head_scale_shift(head_scale_shift),
      .head_nid        (head_nid),
      .head_rb         (head_rb),
      .grp_valid       (gold_grp_valid),
      .grp_marker      (gold_grp_marker),
      .grp_zero_valid  (gold_grp_zero_valid),
      .grp_cell        (gold_grp_cell),
      .grp_slot        (gold_grp_slot),
      .grp_symbol      (gold_grp_symbol),
      .grp_prb         (gold_grp_prb),
      .grp_group       (gold_grp_group),
      .grp_data        (gold_grp_data),
      .grp_run_start   (gold_grp_run_start),
      .grp_unit_start  (gold_grp_unit_start),
      .grp_unit_end    (gold_grp_unit_end),
      .grp_run_end     (gold_grp_run_end),
      .grp_adjacent    (gold_grp_adjacent),
      .grp_tlast       (gold_grp_tlast),
      .grp_antennas    (gold_grp_antennas),
      .grp_width       (gold_grp_width),
      .grp_scale_mant  (gold_grp_scale_mant),
      .grp_scale_shift (gold_grp_scale_shift),
      .grp_credit      (gold_grp_credit),
      .dmrs_req_valid  (gold_dmrs_req_valid),
      .dmrs_req_slot   (gold_dmrs_req_slot),
      .dmrs_req_symbol (gold_dmrs_req_symbol),
      .dmrs_req_nid    (gold_dmrs_req_nid),
      .dmrs_req_rb     (gold_dmrs_req_rb)
  );

  kpd_ceq_in_out_mutant #(
      .RING_W(RING_W)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_write      (ring_write),
      .ring_unwind     (ring_unwind),
      .ring_data       (ring_data),
      .head_valid      (head_valid),
      .head_pop        (mutant_head_pop),
      .head_marker     (head_marker),
      .head_zero_valid (head_zero_valid),
      .head_cell       (head_cell),
      .head_slot       (head_slot),
      .head_symbol     (head_symbol),
      .head_prb        (head_prb),
      .head_run_start  (head_run_start),
      .head_unit_start (head_unit_start),
      .head_unit_end   (head_unit_end),
      .head_run_end    (head_run_end),
      .head_adjacent   (head_adjacent),
      .head_tlast      (head_tlast),
      .head_antennas   (head_antennas),
      .head_width      (head_width),
      .head_scale_mant (head_scale_mant),
      .head_scale_shift(head_scale_shift),
      .head_nid        (head_nid),
      .head_rb         (head_rb),
      .grp_valid       (mutant_grp_valid),
      .grp_marker      (mutant_grp_marker),
      .grp_zero_valid  (mutant_grp_zero_valid),
      .grp_cell        (mutant_grp_cell),
      .grp_slot        (mutant_grp_slot),
      .grp_symbol      (mutant_grp_symbol),
      .grp_prb         (mutant_grp_prb),
      .grp_group       (mutant_grp_group),
      .grp_data        (mutant_grp_data),
      .grp_run_start   (mutant_grp_run_start),
      .grp_unit_start  (mutant_grp_unit_start),
      .grp_unit_end    (mutant_grp_unit_end),
      .grp_run_end     (mutant_grp_run_end),
      .grp_adjacent    (mutant_grp_adjacent),
      .grp_tlast       (mutant_grp_tlast),
      .grp_antennas    (mutant_grp_antennas),
      .grp_width       (mutant_grp_width),
      .grp_scale_mant  (mutant_grp_scale_mant),
      .grp_scale_shift (mutant_grp_scale_shift),
      .grp_credit      (mutant_grp_credit),
      .dmrs_req_valid  (mutant_dmrs_req_valid),
      .dmrs_req_slot   (mutant_dmrs_req_slot),
      .dmrs_req_symbol (mutant_dmrs_req_symbol),
      .dmrs_req_nid    (mutant_dmrs_req_nid),
      .dmrs_req_rb     (mutant_dmrs_req_rb)
  );

  // Every output but grp_zero_valid is compared in every cycle. That field
  // only describes a token, so it is compared while grp_valid is asserted,
  // and UNMASKED compares it in every cycle, which must fail.
  wire outputs_same = (gold_head_pop == mutant_head_pop) && (gold_grp_valid == mutant_grp_valid) &&
      (gold_grp_marker == mutant_grp_marker) && (gold_grp_cell == mutant_grp_cell) &&
      (gold_grp_slot == mutant_grp_slot) && (gold_grp_symbol == mutant_grp_symbol) &&
      (gold_grp_prb == mutant_grp_prb) && (gold_grp_group == mutant_grp_group) &&
      (gold_grp_data == mutant_grp_data) && (gold_grp_run_start == mutant_grp_run_start) &&
      (gold_grp_unit_start == mutant_grp_unit_start) &&
      (gold_grp_unit_end == mutant_grp_unit_end) && (gold_grp_run_end == mutant_grp_run_end) &&
      (gold_grp_adjacent == mutant_grp_adjacent) && (gold_grp_tlast == mutant_grp_tlast) &&
      (gold_grp_antennas == mutant_grp_antennas) && (gold_grp_width == mutant_grp_width) &&
      (gold_grp_scale_mant == mutant_grp_scale_mant) &&
      (gold_grp_scale_shift == mutant_grp_scale_shift) &&
      (gold_grp_credit == mutant_grp_credit) && (gold_dmrs_req_valid == mutant_dmrs_req_valid) &&
      (gold_dmrs_req_slot == mutant_dmrs_req_slot) &&
      (gold_dmrs_req_symbol == mutant_dmrs_req_symbol) &&
      (gold_dmrs_req_nid == mutant_dmrs_req_nid) && (gold_dmrs_req_rb == mutant_dmrs_req_rb);

`ifdef UNMASKED
  wire zero_valid_same = (gold_grp_zero_valid == mutant_grp_zero_valid);
`else
  wire zero_valid_same = !gold_grp_valid || (gold_grp_zero_valid == mutant_grp_zero_valid);
`endif

  // ring, sequencer and token registers
  wire control_same = (u_gold.wr_ptr_reg == u_mutant.wr_ptr_reg) &&
      (u_gold.rd_ptr_reg == u_mutant.rd_ptr_reg) && (u_gold.busy_reg == u_mutant.busy_reg) &&
      (u_gold.group_reg == u_mutant.group_reg) && (u_gold.valid_reg == u_mutant.valid_reg) &&
      (u_gold.marker_reg == u_mutant.marker_reg) &&
      (u_gold.run_start_reg == u_mutant.run_start_reg) &&
      (u_gold.unit_start_reg == u_mutant.unit_start_reg) &&
      (u_gold.unit_end_reg == u_mutant.unit_end_reg) &&
      (u_gold.run_end_reg == u_mutant.run_end_reg) &&
      (u_gold.adjacent_reg == u_mutant.adjacent_reg) && (u_gold.tlast_reg == u_mutant.tlast_reg) &&
      (u_gold.req_valid_reg == u_mutant.req_valid_reg);

  wire payload_same = (u_gold.cell_reg == u_mutant.cell_reg) &&
      (u_gold.slot_reg == u_mutant.slot_reg) && (u_gold.symbol_reg == u_mutant.symbol_reg) &&
      (u_gold.prb_reg == u_mutant.prb_reg) && (u_gold.group_out_reg == u_mutant.group_out_reg) &&
      (u_gold.data_reg == u_mutant.data_reg) && (u_gold.antennas_reg == u_mutant.antennas_reg) &&
      (u_gold.width_reg == u_mutant.width_reg) && (u_gold.mant_reg == u_mutant.mant_reg) &&
      (u_gold.shift_reg == u_mutant.shift_reg) && (u_gold.credit_reg == u_mutant.credit_reg) &&
      (u_gold.req_nid_reg == u_mutant.req_nid_reg) && (u_gold.req_rb_reg == u_mutant.req_rb_reg);

  reg ring_same;
  integer entry;

  always @(*) begin
    ring_same = 1'b1;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (u_gold.ring_reg[entry] != u_mutant.ring_reg[entry]) ring_same = 1'b0;
    end
  end

  wire flag_same = !u_gold.valid_reg || (u_gold.zero_valid_reg == u_mutant.zero_valid_reg);

  // We let both copies power up with the same ring and token payload,
  // which have no reset. The same equalities are asserted after the reset
  // as the induction invariant.
  reg  started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
      assume (control_same && payload_same && ring_same);
    end else begin
      assert (outputs_same);
      assert (zero_valid_same);
      assert (control_same && payload_same && ring_same);
      assert (flag_same);
    end
  end

endmodule
