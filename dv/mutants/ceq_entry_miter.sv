// Input register of kpd_ceq_in against its M36 or M38 copy, sharing every input
`include "kpd_ceq_defs.vh"

module ceq_entry_miter (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_axis_re_tvalid,
    input wire [  `KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata,
    input wire [  `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser,
    input wire                             s_axis_re_tlast,
    input wire                             ctrl_enable,
    input wire [       `KPD_CEQ_CELLS-1:0] cell_enable,
    input wire [       `KPD_CEQ_CELLS-1:0] commit_pending,
    input wire [       `KPD_CEQ_CELLS-1:0] update_done,
    input wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_return,
    input wire [                      1:0] drop_credit
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam OUT_W = 2 + `KPD_CEQ_RE_TDATA_W + `KPD_CEQ_CELL_W + `KPD_CEQ_SLOT_W + `KPD_CEQ_SYM_W +
      `KPD_CEQ_CORESET_W + `KPD_CEQ_PRB_W + `KPD_CEQ_GROUP_W + 7 + 3 * CELLS;

  // outputs of both copies
  wire gold_s_axis_re_tready;
  wire [`KPD_CEQ_CELLS-1:0] gold_commit_take;
  wire gold_s0_go;
  wire [`KPD_CEQ_RE_TDATA_W-1:0] gold_s0_data;
  wire [`KPD_CEQ_CELL_W-1:0] gold_s0_cell;
  wire [`KPD_CEQ_SLOT_W-1:0] gold_s0_slot;
  wire [`KPD_CEQ_SYM_W-1:0] gold_s0_symbol;
  wire [`KPD_CEQ_CORESET_W-1:0] gold_s0_coreset;
  wire [`KPD_CEQ_PRB_W-1:0] gold_s0_prb;
  wire [`KPD_CEQ_GROUP_W-1:0] gold_s0_group;
  wire gold_s0_close;
  wire gold_s0_tlast;
  wire gold_s0_first;
  wire gold_s0_key_change;
  wire gold_s0_seq_ok;
  wire gold_s0_clear;
  wire gold_s0_enable;
  wire [`KPD_CEQ_CELLS-1:0] gold_run_open;
  wire [`KPD_CEQ_CELLS-1:0] gold_update_pending;
  wire mutant_s_axis_re_tready;
  wire [`KPD_CEQ_CELLS-1:0] mutant_commit_take;
  wire mutant_s0_go;
  wire [`KPD_CEQ_RE_TDATA_W-1:0] mutant_s0_data;
  wire [`KPD_CEQ_CELL_W-1:0] mutant_s0_cell;
  wire [`KPD_CEQ_SLOT_W-1:0] mutant_s0_slot;
  wire [`KPD_CEQ_SYM_W-1:0] mutant_s0_symbol;
  wire [`KPD_CEQ_CORESET_W-1:0] mutant_s0_coreset;
  wire [`KPD_CEQ_PRB_W-1:0] mutant_s0_prb;
  wire [`KPD_CEQ_GROUP_W-1:0] mutant_s0_group;
  wire mutant_s0_close;
  wire mutant_s0_tlast;
  wire mutant_s0_first;
  wire mutant_s0_key_change;
  wire mutant_s0_seq_ok;
  wire mutant_s0_clear;
  wire mutant_s0_enable;
  wire [`KPD_CEQ_CELLS-1:0] mutant_run_open;
  wire [`KPD_CEQ_CELLS-1:0] mutant_update_pending;

  wire [OUT_W-1:0] gold_out = {
    gold_s_axis_re_tready,
    gold_commit_take,
    gold_s0_go,
    gold_s0_data,
    gold_s0_cell,
    gold_s0_slot,
    gold_s0_symbol,
    gold_s0_coreset,
    gold_s0_prb,
    gold_s0_group,
    gold_s0_close,
    gold_s0_tlast,
    gold_s0_first,
    gold_s0_key_change,
    gold_s0_seq_ok,
    gold_s0_clear,
    gold_s0_enable,
    gold_run_open,
    gold_update_pending
  };

  wire [OUT_W-1:0] mutant_out = {
    mutant_s_axis_re_tready,
    mutant_commit_take,
    mutant_s0_go,
    mutant_s0_data,
    mutant_s0_cell,
    mutant_s0_slot,
    mutant_s0_symbol,
    mutant_s0_coreset,
    mutant_s0_prb,
    mutant_s0_group,
    mutant_s0_close,
    mutant_s0_tlast,
    mutant_s0_first,
    mutant_s0_key_change,
    mutant_s0_seq_ok,
    mutant_s0_clear,
    mutant_s0_enable,
    mutant_run_open,
    mutant_update_pending
  };

  // both copies
  kpd_ceq_in_entry u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(gold_s_axis_re_tready),
      .s_axis_re_tdata (s_axis_re_tdata),
      .s_axis_re_tuser (s_axis_re_tuser),
      .s_axis_re_tlast (s_axis_re_tlast),
      .ctrl_enable     (ctrl_enable),
      .cell_enable     (cell_enable),
      .commit_pending  (commit_pending),
      .commit_take     (gold_commit_take),
      .update_done     (update_done),
      .credit_return   (credit_return),
      .drop_credit     (drop_credit),
      .s0_go           (gold_s0_go),
      .s0_data         (gold_s0_data),
      .s0_cell         (gold_s0_cell),
      .s0_slot         (gold_s0_slot),
      .s0_symbol       (gold_s0_symbol),
      .s0_coreset      (gold_s0_coreset),
      .s0_prb          (gold_s0_prb),
      .s0_group        (gold_s0_group),
      .s0_close        (gold_s0_close),
      .s0_tlast        (gold_s0_tlast),
      .s0_first        (gold_s0_first),
      .s0_key_change   (gold_s0_key_change),
      .s0_seq_ok       (gold_s0_seq_ok),
      .s0_clear        (gold_s0_clear),
      .s0_enable       (gold_s0_enable),
      .run_open        (gold_run_open),
      .update_pending  (gold_update_pending)
  );

  kpd_ceq_in_entry_mutant u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(mutant_s_axis_re_tready),
      .s_axis_re_tdata (s_axis_re_tdata),
      .s_axis_re_tuser (s_axis_re_tuser),
      .s_axis_re_tlast (s_axis_re_tlast),
      .ctrl_enable     (ctrl_enable),
      .cell_enable     (cell_enable),
      .commit_pending  (commit_pending),
      .commit_take     (mutant_commit_take),
      .update_done     (update_done),
      .credit_return   (credit_return),
      .drop_credit     (drop_credit),
      .s0_go           (mutant_s0_go),
      .s0_data         (mutant_s0_data),
      .s0_cell         (mutant_s0_cell),
      .s0_slot         (mutant_s0_slot),
      .s0_symbol       (mutant_s0_symbol),
      .s0_coreset      (mutant_s0_coreset),
      .s0_prb          (mutant_s0_prb),
      .s0_group        (mutant_s0_group),
      .s0_close        (mutant_s0_close),
      .s0_tlast        (mutant_s0_tlast),
      .s0_first        (mutant_s0_first),
      .s0_key_change   (mutant_s0_key_change),
      .s0_seq_ok       (mutant_s0_seq_ok),
      .s0_clear        (mutant_s0_clear),
      .s0_enable       (mutant_s0_enable),
      .run_open        (mutant_run_open),
      .update_pending  (mutant_update_pending)
  );

  // stream tracker and input register
  wire tracker_same = (u_gold.open_reg == u_mutant.open_reg) &&
      (u_gold.last_cell_reg == u_mutant.last_cell_reg) &&
      (u_gold.last_slot_reg == u_mutant.last_slot_reg) &&
      (u_gold.last_symbol_reg == u_mutant.last_symbol_reg) &&
      (u_gold.last_coreset_reg == u_mutant.last_coreset_reg) &&
      (u_gold.last_prb_reg == u_mutant.last_prb_reg);

  wire input_same = (u_gold.s0_valid_reg == u_mutant.s0_valid_reg) &&
      (u_gold.s0_fresh_reg == u_mutant.s0_fresh_reg) &&
      (u_gold.s0_data_reg == u_mutant.s0_data_reg) && (u_gold.s0_cell_reg == u_mutant.s0_cell_reg) &&
      (u_gold.s0_slot_reg == u_mutant.s0_slot_reg) &&
      (u_gold.s0_symbol_reg == u_mutant.s0_symbol_reg) &&
      (u_gold.s0_coreset_reg == u_mutant.s0_coreset_reg) &&
      (u_gold.s0_prb_reg == u_mutant.s0_prb_reg) && (u_gold.s0_group_reg == u_mutant.s0_group_reg) &&
      (u_gold.s0_close_reg == u_mutant.s0_close_reg) &&
      (u_gold.s0_tlast_reg == u_mutant.s0_tlast_reg) &&
      (u_gold.s0_first_reg == u_mutant.s0_first_reg) &&
      (u_gold.s0_key_change_reg == u_mutant.s0_key_change_reg) &&
      (u_gold.s0_seq_ok_reg == u_mutant.s0_seq_ok_reg) &&
      (u_gold.s0_clear_reg == u_mutant.s0_clear_reg) &&
      (u_gold.s0_enable_reg == u_mutant.s0_enable_reg) &&
      (u_gold.s0_kept_reg == u_mutant.s0_kept_reg) &&
      (u_gold.had_run_reg == u_mutant.had_run_reg) && (u_gold.credit_reg == u_mutant.credit_reg);

  reg cells_same;
  reg slots_same;
  integer index;

  always @(*) begin
    cells_same = 1'b1;
    slots_same = 1'b1;
    for (index = 0; index < CELLS; index = index + 1) begin
      if ((u_gold.map_slot_reg[index] != u_mutant.map_slot_reg[index]) ||
          (u_gold.map_symbol_reg[index] != u_mutant.map_symbol_reg[index]) ||
          (u_gold.requests_reg[index] != u_mutant.requests_reg[index]))
        cells_same = 1'b0;
      if (u_gold.prev_slot_reg[index] != u_mutant.prev_slot_reg[index]) slots_same = 1'b0;
    end
  end

  wire group_same = (u_gold.last_group_reg == u_mutant.last_group_reg);

  // The mutated register may differ only where it is never read: the last
  // group while no run is open (M36), the previous slot of a cell without a
  // run (M38). STRICT asks for it to be equal, which must fail.
`ifdef STRICT
  wire mutated_same = group_same && slots_same;
`elsif MUTANT_M36
  wire mutated_same = (!u_gold.open_reg || group_same) && slots_same;
`else
  reg slots_read_same;

  always @(*) begin
    slots_read_same = 1'b1;
    for (index = 0; index < CELLS; index = index + 1) begin
      if (u_gold.had_run_reg[index] && (u_gold.prev_slot_reg[index] != u_mutant.prev_slot_reg[index]))
        slots_read_same = 1'b0;
    end
  end

  wire mutated_same = group_same && slots_read_same;
`endif

  // The input register has no reset and keeps its power-up value through
  // the reset, so both copies start from the same state apart from the
  // mutated register. The same equalities are asserted after the reset as
  // the induction invariant.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
      assume (tracker_same && input_same && cells_same);
`ifdef MUTANT_M36
      assume (slots_same);
`else
      assume (group_same);
`endif
    end else begin
      assert (gold_out == mutant_out);
      assert (tracker_same && input_same && cells_same);
      assert (mutated_same);
    end
  end

endmodule
