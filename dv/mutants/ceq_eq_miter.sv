// Equalizer against its M56 or M57 copy, sharing every input
`include "kpd_ceq_defs.vh"

module ceq_eq_miter (
    input wire clk,
    input wire rst_n,
    input wire est_valid,
    input wire est_marker,
    input wire est_zero_valid,
    input wire [`KPD_CEQ_CELL_W-1:0] est_cell,
    input wire [`KPD_CEQ_SLOT_W-1:0] est_slot,
    input wire [`KPD_CEQ_SYM_W-1:0] est_symbol,
    input wire [`KPD_CEQ_PRB_W-1:0] est_prb,
    input wire [`KPD_CEQ_GROUP_W-1:0] est_group,
    input wire est_run_start,
    input wire est_run_end,
    input wire est_adjacent,
    input wire est_tlast,
    input wire [1:0] est_antennas,
    input wire [`KPD_CEQ_CREDIT_W-1:0] est_credit,
    input wire [`KPD_CEQ_PAYLOAD_W-1:0] est_payload,
    input wire [`KPD_CEQ_PAYLOAD_W-1:0] est_channel,
    input wire [`KPD_CEQ_SCALE_W-1:0] est_scale_mant,
    input wire [`KPD_CEQ_SHIFT_W-1:0] est_scale_shift
);

  localparam LATENCY = 7;
  localparam LANES = `KPD_CEQ_PAYLOAD_RES * `KPD_CEQ_ANTENNAS;
  localparam PARTS = 2 * `KPD_CEQ_PAYLOAD_RES;
  localparam SLICES = 3;

  // outputs of both copies
  wire gold_eq_valid;
  wire gold_eq_marker;
  wire gold_eq_zero_valid;
  wire [`KPD_CEQ_CELL_W-1:0] gold_eq_cell;
  wire [`KPD_CEQ_SLOT_W-1:0] gold_eq_slot;
  wire [`KPD_CEQ_SYM_W-1:0] gold_eq_symbol;
  wire [`KPD_CEQ_PRB_W-1:0] gold_eq_prb;
  wire [`KPD_CEQ_GROUP_W-1:0] gold_eq_group;
  wire gold_eq_run_end;
  wire gold_eq_adjacent;
  wire gold_eq_tlast;
  wire [`KPD_CEQ_CREDIT_W-1:0] gold_eq_credit;
  wire [`KPD_CEQ_GROUP_LLRS_W-1:0] gold_eq_llr;
  wire [2:0] gold_ev_saturated;
  wire [`KPD_CEQ_CELL_W-1:0] gold_ev_saturated_cell;
  wire mutant_eq_valid;
  wire mutant_eq_marker;
  wire mutant_eq_zero_valid;
  wire [`KPD_CEQ_CELL_W-1:0] mutant_eq_cell;
  wire [`KPD_CEQ_SLOT_W-1:0] mutant_eq_slot;
  wire [`KPD_CEQ_SYM_W-1:0] mutant_eq_symbol;
  wire [`KPD_CEQ_PRB_W-1:0] mutant_eq_prb;
  wire [`KPD_CEQ_GROUP_W-1:0] mutant_eq_group;
  wire mutant_eq_run_end;
  wire mutant_eq_adjacent;
  wire mutant_eq_tlast;
  wire [`KPD_CEQ_CREDIT_W-1:0] mutant_eq_credit;
  wire [`KPD_CEQ_GROUP_LLRS_W-1:0] mutant_eq_llr;
  wire [2:0] mutant_ev_saturated;
  wire [`KPD_CEQ_CELL_W-1:0] mutant_ev_saturated_cell;

  kpd_ceq_eq u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .est_valid        (est_valid),
      .est_marker       (est_marker),
      .est_zero_valid   (est_zero_valid),
      .est_cell         (est_cell),
      .est_slot         (est_slot),
      .est_symbol       (est_symbol),
      .est_prb          (est_prb),
      .est_group        (est_group),
      .est_run_start    (est_run_start),
      .est_run_end      (est_run_end),
      .est_adjacent     (est_adjacent),
      .est_tlast        (est_tlast),
      .est_antennas     (est_antennas),
      .est_credit       (est_credit),
      .est_payload      (est_payload),
      .est_channel      (est_channel),
      .est_scale_mant   (est_scale_mant),
      .est_scale_shift  (est_scale_shift),
      .eq_valid         (gold_eq_valid),
      .eq_marker        (gold_eq_marker),
      .eq_zero_valid    (gold_eq_zero_valid),
      .eq_cell          (gold_eq_cell),
      .eq_slot          (gold_eq_slot),
      .eq_symbol        (gold_eq_symbol),
      .eq_prb           (gold_eq_prb),
      .eq_group         (gold_eq_group),
      .eq_run_end       (gold_eq_run_end),
      .eq_adjacent      (gold_eq_adjacent),
      .eq_tlast         (gold_eq_tlast),
      .eq_credit        (gold_eq_credit),
      .eq_llr           (gold_eq_llr),
      .ev_saturated     (gold_ev_saturated),
      .ev_saturated_cell(gold_ev_saturated_cell)
  );

  kpd_ceq_eq_mutant u_mutant (
      .clk              (clk),
      .rst_n            (rst_n),
      .est_valid        (est_valid),
      .est_marker       (est_marker),
      .est_zero_valid   (est_zero_valid),
      .est_cell         (est_cell),
      .est_slot         (est_slot),
      .est_symbol       (est_symbol),
      .est_prb          (est_prb),
      .est_group        (est_group),
      .est_run_start    (est_run_start),
      .est_run_end      (est_run_end),
      .est_adjacent     (est_adjacent),
      .est_tlast        (est_tlast),
      .est_antennas     (est_antennas),
      .est_credit       (est_credit),
      .est_payload      (est_payload),
      .est_channel      (est_channel),
      .est_scale_mant   (est_scale_mant),
      .est_scale_shift  (est_scale_shift),
      .eq_valid         (mutant_eq_valid),
      .eq_marker        (mutant_eq_marker),
      .eq_zero_valid    (mutant_eq_zero_valid),
      .eq_cell          (mutant_eq_cell),
      .eq_slot          (mutant_eq_slot),
      .eq_symbol        (mutant_eq_symbol),
      .eq_prb           (mutant_eq_prb),
      .eq_group         (mutant_eq_group),
      .eq_run_end       (mutant_eq_run_end),
      .eq_adjacent      (mutant_eq_adjacent),
      .eq_tlast         (mutant_eq_tlast),
      .eq_credit        (mutant_eq_credit),
      .eq_llr           (mutant_eq_llr),
      .ev_saturated     (mutant_ev_saturated),
      .ev_saturated_cell(mutant_ev_saturated_cell)
  );

  wire outputs_same = (gold_eq_valid == mutant_eq_valid) &&
      (gold_eq_marker == mutant_eq_marker) &&
      (gold_eq_zero_valid == mutant_eq_zero_valid) &&
      (gold_eq_cell == mutant_eq_cell) &&
      (gold_eq_slot == mutant_eq_slot) &&
      (gold_eq_symbol == mutant_eq_symbol) &&
      (gold_eq_prb == mutant_eq_prb) &&
      (gold_eq_group == mutant_eq_group) &&
      (gold_eq_run_end == mutant_eq_run_end) &&
      (gold_eq_adjacent == mutant_eq_adjacent) &&
      (gold_eq_tlast == mutant_eq_tlast) &&
      (gold_eq_credit == mutant_eq_credit) &&
      (gold_eq_llr == mutant_eq_llr) &&
      (gold_ev_saturated == mutant_ev_saturated) &&
      (gold_ev_saturated_cell == mutant_ev_saturated_cell);

  // pipeline control and side fields
  reg control_same;
  integer index;

  always @(*) begin
    control_same = (u_gold.valid_reg == u_mutant.valid_reg) &&
        (u_gold.saturated_reg == u_mutant.saturated_reg);
    for (index = 1; index <= LATENCY; index = index + 1) begin
      if (u_gold.side_reg[index] != u_mutant.side_reg[index]) control_same = 1'b0;
    end
    for (index = 1; index <= LATENCY - 2; index = index + 1) begin
      if (u_gold.mant_reg[index] != u_mutant.mant_reg[index]) control_same = 1'b0;
    end
    for (index = 1; index <= 3; index = index + 1) begin
      if (u_gold.shift_reg[index] != u_mutant.shift_reg[index]) control_same = 1'b0;
    end
  end

  // datapath, stage by stage
  reg datapath_same;

  always @(*) begin
    datapath_same = 1'b1;
    for (index = 0; index < SLICES * LANES; index = index + 1) begin
      if ((u_gold.prod_ii_reg[index] != u_mutant.prod_ii_reg[index]) ||
          (u_gold.prod_qq_reg[index] != u_mutant.prod_qq_reg[index]) ||
          (u_gold.prod_iq_reg[index] != u_mutant.prod_iq_reg[index]) ||
          (u_gold.prod_qi_reg[index] != u_mutant.prod_qi_reg[index]))
        datapath_same = 1'b0;
    end
    for (index = 0; index < SLICES * PARTS; index = index + 1) begin
      if ((u_gold.half_low_reg[index] != u_mutant.half_low_reg[index]) ||
          (u_gold.half_high_reg[index] != u_mutant.half_high_reg[index]) ||
          (u_gold.scaled_reg[index] != u_mutant.scaled_reg[index]))
        datapath_same = 1'b0;
    end
    for (index = 0; index < PARTS; index = index + 1) begin
      if ((u_gold.z_reg[index] != u_mutant.z_reg[index]) ||
          (u_gold.shifted_reg[index] != u_mutant.shifted_reg[index]) ||
          (u_gold.round_reg[index] != u_mutant.round_reg[index]) ||
          (u_gold.t_reg[index] != u_mutant.t_reg[index]) ||
          (u_gold.llr_reg[index] != u_mutant.llr_reg[index]))
        datapath_same = 1'b0;
    end
  end

  // We let both copies power up with the same datapath, which has no
  // reset. Every register stays equal after the reset, including the one
  // whose next value the mutant computes differently, and that equality is
  // the induction invariant.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
      assume (control_same && datapath_same);
    end else begin
      assert (outputs_same);
      assert (control_same && datapath_same);
    end
  end

endmodule
