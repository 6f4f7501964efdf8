// REG assembly from LLR beats, one partial REG per cell_index
//
// A beat arrives already shifted to its RE position inside a double-width
// REG, so the low half lands in the REG of its own PRB and the high half is
// the start of the next PRB. A beat completes at most one REG, which leaves
// at most one row write per beat. Any break of continuity drops the partial
// REG and flags a framing error.
`include "kpd_defs.vh"

module kpd_llrbuf_gearbox (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       beat_valid,
    input  wire [    `KPD_CELL_W-1:0] beat_cell,
    input  wire [     `KPD_CTX_W-1:0] beat_ctx,
    input  wire [    `KPD_SLOT_W-1:0] beat_slot,
    input  wire [     `KPD_SYM_W-1:0] beat_sym,
    input  wire [     `KPD_PRB_W-1:0] beat_prb,
    input  wire [                3:0] beat_re,
    input  wire [                3:0] beat_nre,
    input  wire                       beat_last,
    input  wire [  2*`KPD_ROW_W-25:0] beat_wide,
    input  wire [`KPD_ROW_ADDR_W-1:0] beat_base,
    input  wire                       cancel,
    input  wire [    `KPD_CELL_W-1:0] cancel_cell,
    input  wire [     `KPD_CTX_W-1:0] cancel_ctx,
    output wire                       wr_valid,
    output wire [`KPD_ROW_ADDR_W-1:0] wr_row,
    output wire [     `KPD_ROW_W-1:0] wr_data,
    output wire                       framing
);

  localparam REG_RES = 9;
  localparam LAST_PRB = `KPD_NPRB - 1;
  localparam WIDE_W = 2 * `KPD_ROW_W - 24;
  localparam SPILL_W = WIDE_W - `KPD_ROW_W;

  // partial REG per cell_index
  reg     [ `KPD_CELLS-1:0] pend_valid_reg;
  reg     [`KPD_SLOT_W-1:0] pend_slot_reg   [0:`KPD_CELLS-1];
  reg     [ `KPD_SYM_W-1:0] pend_sym_reg    [0:`KPD_CELLS-1];
  reg     [ `KPD_PRB_W-1:0] pend_prb_reg    [0:`KPD_CELLS-1];
  reg     [            3:0] pend_count_reg  [0:`KPD_CELLS-1];
  reg     [ `KPD_CTX_W-1:0] pend_ctx_reg    [0:`KPD_CELLS-1];
  reg     [ `KPD_ROW_W-1:0] pend_data_reg   [0:`KPD_CELLS-1];

  wire                      pend_valid;
  wire                      malformed;
  wire                      cont;
  wire                      start;
  wire    [            3:0] room;
  wire    [            3:0] first_count;
  wire    [            3:0] spill_count;
  wire    [            3:0] count_after;
  wire                      complete;
  wire                      spill_ok;
  wire    [ `KPD_ROW_W-1:0] merged;
  wire    [ `KPD_ROW_W-1:0] spill_data;
  wire                      keep_merged;
  wire                      next_valid;
  wire                      dropped_partial;
  wire                      cancel_pend;
  reg     [ `KPD_ROW_W-1:0] clamped;
  integer                   llr;

  assign pend_valid = pend_valid_reg[beat_cell];
  assign malformed = (beat_re >= REG_RES) | (beat_nre == 4'd0) | (beat_nre > 4'd8) |
      (beat_prb > LAST_PRB);

  // continuity
  assign cont = pend_valid & (pend_slot_reg[beat_cell] == beat_slot) &
      (pend_sym_reg[beat_cell] == beat_sym) & (pend_prb_reg[beat_cell] == beat_prb) &
      (pend_count_reg[beat_cell] == beat_re) & (beat_re != 4'd0);
  assign start = (beat_re == 4'd0);

  assign room = REG_RES[3:0] - beat_re;
  assign first_count = (beat_nre < room) ? beat_nre : room;
  assign spill_count = beat_nre - first_count;
  assign count_after = beat_re + first_count;
  assign complete = (cont | start) & (count_after == REG_RES[3:0]);
  assign spill_ok = (spill_count != 4'd0) & (beat_prb != LAST_PRB);

  assign merged = (cont ? pend_data_reg[beat_cell] : {`KPD_ROW_W{1'b0}}) |
      beat_wide[`KPD_ROW_W-1:0];
  assign spill_data = {{(`KPD_ROW_W - SPILL_W) {1'b0}}, beat_wide[WIDE_W-1:`KPD_ROW_W]};

  assign keep_merged = (cont | start) & ~complete;
  assign next_valid = ~malformed & ~beat_last & (spill_ok | keep_merged);
  assign dropped_partial = pend_valid & ~cont;

  // a partial left at the symbol end is broken too
  assign framing = beat_valid & (malformed | dropped_partial | (~cont & ~start) |
                                 ((spill_count != 4'd0) & ~spill_ok) |
                                 (beat_last & (spill_ok | keep_merged)));

  assign wr_valid = beat_valid & ~malformed & complete;
  assign wr_row = beat_base + {{(`KPD_ROW_ADDR_W - `KPD_PRB_W) {1'b0}}, beat_prb};

  // -32 is stored as -31
  always @(*) begin
    for (llr = 0; llr < `KPD_REG_LLRS; llr = llr + 1) begin
      clamped[llr*`KPD_LLR_W+:`KPD_LLR_W] = merged[llr*`KPD_LLR_W+:`KPD_LLR_W];
      if (merged[llr*`KPD_LLR_W+:`KPD_LLR_W] == 6'b100000) begin
        clamped[llr*`KPD_LLR_W+:`KPD_LLR_W] = 6'b100001;
      end
    end
  end
  assign wr_data = clamped;

  // partial update
  assign cancel_pend = cancel & pend_valid_reg[cancel_cell] &
      (pend_ctx_reg[cancel_cell] == cancel_ctx);

  genvar cell_index;
  generate
    for (cell_index = 0; cell_index < `KPD_CELLS; cell_index = cell_index + 1) begin : g_cell
      wire this_beat;
      wire this_cancel;

      assign this_beat   = beat_valid & (beat_cell == cell_index);
      assign this_cancel = cancel_pend & (cancel_cell == cell_index);

      always @(posedge clk) begin
        if (!rst_n) begin
          pend_valid_reg[cell_index] <= 1'b0;
        end else if (this_cancel) begin
          pend_valid_reg[cell_index] <= 1'b0;
        end else if (this_beat) begin
          pend_valid_reg[cell_index] <= next_valid;
        end
      end

      always @(posedge clk) begin
        if (this_beat) begin
          pend_slot_reg[cell_index] <= beat_slot;
          pend_sym_reg[cell_index]  <= beat_sym;
          pend_ctx_reg[cell_index]  <= beat_ctx;
          if (spill_ok) begin
            pend_prb_reg[cell_index]   <= beat_prb + 1'b1;
            pend_count_reg[cell_index] <= spill_count;
            pend_data_reg[cell_index]  <= spill_data;
          end else begin
            pend_prb_reg[cell_index]   <= beat_prb;
            pend_count_reg[cell_index] <= count_after;
            pend_data_reg[cell_index]  <= merged;
          end
        end
      end
    end
  endgenerate

endmodule
