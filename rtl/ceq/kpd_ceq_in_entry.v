// Input register of kpd_ceq_in with the stream tracker and the per-cell bookkeeping
//
// A beat is taken into the input register whenever there is credit and the
// register is free or leaving. The stream tracker compares every taken beat
// with the one before it, so run starts, key changes and the group/PRB order
// are known from the stream alone. The first beat of a run waits in the
// register while its cell has a COMMIT copy or noise update outstanding,
// and the COMMIT copy of a slot boundary is triggered from here.
`include "kpd_ceq_defs.vh"

module kpd_ceq_in_entry (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             s_axis_re_tvalid,
    output wire                             s_axis_re_tready,
    input  wire [  `KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata,
    input  wire [  `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser,
    input  wire                             s_axis_re_tlast,
    input  wire                             ctrl_enable,
    input  wire [       `KPD_CEQ_CELLS-1:0] cell_enable,
    input  wire [       `KPD_CEQ_CELLS-1:0] commit_pending,
    output wire [       `KPD_CEQ_CELLS-1:0] commit_take,
    input  wire [       `KPD_CEQ_CELLS-1:0] update_done,
    input  wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_return,
    input  wire [                      1:0] drop_credit,
    output wire                             s0_go,
    output wire [  `KPD_CEQ_RE_TDATA_W-1:0] s0_data,
    output wire [      `KPD_CEQ_CELL_W-1:0] s0_cell,
    output wire [      `KPD_CEQ_SLOT_W-1:0] s0_slot,
    output wire [       `KPD_CEQ_SYM_W-1:0] s0_symbol,
    output wire [   `KPD_CEQ_CORESET_W-1:0] s0_coreset,
    output wire [       `KPD_CEQ_PRB_W-1:0] s0_prb,
    output wire [     `KPD_CEQ_GROUP_W-1:0] s0_group,
    output wire                             s0_close,
    output wire                             s0_tlast,
    output wire                             s0_first,
    output wire                             s0_key_change,
    output wire                             s0_seq_ok,
    output wire                             s0_clear,
    output wire                             s0_enable,
    output wire [       `KPD_CEQ_CELLS-1:0] run_open,
    output wire [       `KPD_CEQ_CELLS-1:0] update_pending
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CELL_W = `KPD_CEQ_CELL_W;
  localparam SLOT_W = `KPD_CEQ_SLOT_W;
  localparam SYM_W = `KPD_CEQ_SYM_W;
  localparam CS_W = `KPD_CEQ_CORESET_W;
  localparam PRB_W = `KPD_CEQ_PRB_W;
  localparam GROUP_W = `KPD_CEQ_GROUP_W;
  localparam CREDIT_W = `KPD_CEQ_CREDIT_CNT_W;
  localparam [CREDIT_W-1:0] CREDIT_FULL = `KPD_CEQ_FIFO_DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_MIN = 2;
  localparam COUNT_W = 5;
  localparam [GROUP_W-1:0] GROUP_LAST = 2'd2;

  // beat fields at the port
  wire [CELL_W-1:0] in_cell = s_axis_re_tuser[`KPD_CEQ_TU_CELL];
  wire [SLOT_W-1:0] in_slot = s_axis_re_tuser[`KPD_CEQ_TU_SLOT];
  wire [SYM_W-1:0] in_symbol = s_axis_re_tuser[`KPD_CEQ_TU_SYM];
  wire [CS_W-1:0] in_coreset = s_axis_re_tuser[`KPD_CEQ_TU_CORESET];
  wire [PRB_W-1:0] in_prb = s_axis_re_tuser[`KPD_CEQ_TU_PRB];
  wire [GROUP_W-1:0] in_group = s_axis_re_tuser[`KPD_CEQ_TU_GROUP];
  wire in_close = s_axis_re_tuser[`KPD_CEQ_TU_RUN_END] | s_axis_re_tlast;

  // stream tracker
  reg open_reg;
  reg [CELL_W-1:0] last_cell_reg;
  reg [SLOT_W-1:0] last_slot_reg;
  reg [SYM_W-1:0] last_symbol_reg;
  reg [CS_W-1:0] last_coreset_reg;
  reg [PRB_W-1:0] last_prb_reg;
  reg [GROUP_W-1:0] last_group_reg;
  reg [SLOT_W-1:0] map_slot_reg[0:CELLS-1];
  reg [SYM_W-1:0] map_symbol_reg[0:CELLS-1];

  // input register
  reg s0_valid_reg;
  reg s0_fresh_reg;
  reg [`KPD_CEQ_RE_TDATA_W-1:0] s0_data_reg;
  reg [CELL_W-1:0] s0_cell_reg;
  reg [SLOT_W-1:0] s0_slot_reg;
  reg [SYM_W-1:0] s0_symbol_reg;
  reg [CS_W-1:0] s0_coreset_reg;
  reg [PRB_W-1:0] s0_prb_reg;
  reg [GROUP_W-1:0] s0_group_reg;
  reg s0_close_reg;
  reg s0_tlast_reg;
  reg s0_first_reg;
  reg s0_key_change_reg;
  reg s0_seq_ok_reg;
  reg s0_clear_reg;
  reg s0_enable_reg;
  reg s0_kept_reg;

  // per-cell bookkeeping
  reg [CELLS-1:0] had_run_reg;
  reg [SLOT_W-1:0] prev_slot_reg[0:CELLS-1];
  reg [COUNT_W-1:0] requests_reg[0:CELLS-1];
  reg [CREDIT_W-1:0] credit_reg;

  wire take_beat;
  wire s0_wait;

  // checks of the port beat against the one before it
  wire key_same = open_reg & (in_cell == last_cell_reg) & (in_slot == last_slot_reg) &
      (in_symbol == last_symbol_reg) & (in_coreset == last_coreset_reg);
  wire in_first = ~key_same;
  wire in_key_change = open_reg & ~key_same;
  wire in_seq_ok = in_first ? (in_group == 2'd0) :
      (last_group_reg == GROUP_LAST) ? ((in_group == 2'd0) & (in_prb > last_prb_reg)) :
      ((in_group == last_group_reg + 2'd1) & (in_prb == last_prb_reg));
  wire in_clear = in_first &
      ((map_slot_reg[in_cell] != in_slot) | (map_symbol_reg[in_cell] != in_symbol));

  integer cell_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg         <= 1'b0;
      last_cell_reg    <= {CELL_W{1'b0}};
      last_slot_reg    <= {SLOT_W{1'b0}};
      last_symbol_reg  <= {SYM_W{1'b0}};
      last_coreset_reg <= {CS_W{1'b0}};
      last_prb_reg     <= {PRB_W{1'b0}};
      last_group_reg   <= {GROUP_W{1'b0}};
      for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
        map_slot_reg[cell_index]   <= {SLOT_W{1'b0}};
        map_symbol_reg[cell_index] <= {SYM_W{1'b0}};
      end
    end else if (take_beat) begin
      open_reg         <= ~in_close;
      last_cell_reg    <= in_cell;
      last_slot_reg    <= in_slot;
      last_symbol_reg  <= in_symbol;
      last_coreset_reg <= in_coreset;
      last_prb_reg     <= in_prb;
      last_group_reg   <= in_group;
      if (in_first) begin
        map_slot_reg[in_cell]   <= in_slot;
        map_symbol_reg[in_cell] <= in_symbol;
      end
    end
  end

  // input register
  assign take_beat = s_axis_re_tvalid & s_axis_re_tready;
  assign s0_go = s0_valid_reg & ~s0_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
      s0_fresh_reg <= 1'b0;
    end else begin
      s0_valid_reg <= take_beat | (s0_valid_reg & ~s0_go);
      s0_fresh_reg <= take_beat;
    end
  end

  always @(posedge clk) begin
    if (take_beat) begin
      s0_data_reg       <= s_axis_re_tdata;
      s0_cell_reg       <= in_cell;
      s0_slot_reg       <= in_slot;
      s0_symbol_reg     <= in_symbol;
      s0_coreset_reg    <= in_coreset;
      s0_prb_reg        <= in_prb;
      s0_group_reg      <= in_group;
      s0_close_reg      <= in_close;
      s0_tlast_reg      <= s_axis_re_tlast;
      s0_first_reg      <= in_first;
      s0_key_change_reg <= in_key_change;
      s0_seq_ok_reg     <= in_seq_ok;
      s0_clear_reg      <= in_clear;
    end
  end

  // CTRL.ENABLE of the beat's run
  // We sample it in the cycle after the take, so that a write completing in
  // the take's cycle comes first, and hold it while the beat waits. s0_kept
  // says whether it has stayed set since, because a clear during the wait
  // forgets the waiting run as the cell's previous run.
  wire s0_kept = ctrl_enable & (s0_fresh_reg | s0_kept_reg);

  assign s0_enable = s0_fresh_reg ? ctrl_enable : s0_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_enable_reg <= 1'b0;
      s0_kept_reg   <= 1'b0;
    end else begin
      s0_enable_reg <= s0_enable;
      s0_kept_reg   <= s0_kept;
    end
  end

  // COMMIT copies: at once for a cell without a previous run, else at the
  // first beat of a run whose slot differs from the previous run's
  wire             boundary = s0_valid_reg & s0_fresh_reg & s0_first_reg &
      commit_pending[s0_cell_reg] & had_run_reg[s0_cell_reg] &
      (prev_slot_reg[s0_cell_reg] != s0_slot_reg);
  reg [CELLS-1:0] take;

  // A held first beat counts as its cell's run from the cycle it was taken,
  // but had_run_reg is only set when it leaves. We block the copy at once
  // meanwhile, so that a COMMIT written during the wait waits for the slot
  // boundary and cannot change the settings of the held run.
  wire first_held = s0_valid_reg & ~s0_fresh_reg & s0_first_reg;

  always @(*) begin
    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
      take[cell_index] = (commit_pending[cell_index] & ~had_run_reg[cell_index] &
          ~(first_held & (s0_cell_reg == cell_index[CELL_W-1:0]))) |
          (boundary & (s0_cell_reg == cell_index[CELL_W-1:0]));
    end
  end

  assign commit_take = take;

  // The take of this cycle holds the beat as well, because its recompute
  // request only shows in the count from the next cycle.
  assign s0_wait = s0_valid_reg & s0_first_reg &
      ((requests_reg[s0_cell_reg] != {COUNT_W{1'b0}}) | take[s0_cell_reg]);

  // previous run and outstanding update requests
  always @(posedge clk) begin
    if (!rst_n) begin
      had_run_reg <= {CELLS{1'b0}};
      for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
        prev_slot_reg[cell_index] <= {SLOT_W{1'b0}};
        requests_reg[cell_index]  <= {COUNT_W{1'b0}};
      end
    end else begin
      for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
        if (!ctrl_enable || !cell_enable[cell_index]) begin
          had_run_reg[cell_index] <= 1'b0;
        end else if (s0_go && s0_first_reg && s0_kept && s0_cell_reg == cell_index[CELL_W-1:0]) begin
          had_run_reg[cell_index]   <= 1'b1;
          prev_slot_reg[cell_index] <= s0_slot_reg;
        end
        requests_reg[cell_index] <= requests_reg[cell_index] + {{(COUNT_W - 1) {1'b0}}, take[cell_index]} +
            {{(COUNT_W - 1) {1'b0}}, s0_go & s0_tlast_reg & (s0_cell_reg == cell_index[CELL_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, update_done[cell_index]};
      end
    end
  end

  // credit counter
  wire [1:0] reserve = take_beat ? (s_axis_re_tlast ? 2'd2 : 2'd1) : 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= CREDIT_FULL;
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 2) {1'b0}}, reserve} + credit_return +
          {{(CREDIT_W - 2) {1'b0}}, drop_credit};
    end
  end

  assign s_axis_re_tready = rst_n & (credit_reg >= CREDIT_MIN) & ~s0_wait;

  // status
  genvar status_cell;
  generate
    for (status_cell = 0; status_cell < CELLS; status_cell = status_cell + 1) begin : g_status
      assign run_open[status_cell] = open_reg & (last_cell_reg == status_cell);
      assign update_pending[status_cell] = requests_reg[status_cell] != {COUNT_W{1'b0}};
    end
  endgenerate

  assign s0_data       = s0_data_reg;
  assign s0_cell       = s0_cell_reg;
  assign s0_slot       = s0_slot_reg;
  assign s0_symbol     = s0_symbol_reg;
  assign s0_coreset    = s0_coreset_reg;
  assign s0_prb        = s0_prb_reg;
  assign s0_group      = s0_group_reg;
  assign s0_close      = s0_close_reg;
  assign s0_tlast      = s0_tlast_reg;
  assign s0_first      = s0_first_reg;
  assign s0_key_change = s0_key_change_reg;
  assign s0_seq_ok     = s0_seq_ok_reg;
  assign s0_clear      = s0_clear_reg;

endmodule
