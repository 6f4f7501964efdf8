// Published windows of one cell and the beat classification against them
//
// The windows sit in an eight-entry circular queue in publish order, and the
// head entry is the open window. A cancelled entry stays in place, marked, so
// the head logic can pop it without a search. The cell also remembers the
// symbols of its cancelled windows and its last two retired slots, which lets
// late beats for them be dropped without an error.
`include "kpd_defs.vh"

module kpd_llrbuf_window (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push,
    input  wire [ `KPD_CTX_W-1:0] push_ctx,
    input  wire [`KPD_SLOT_W-1:0] push_slot,
    input  wire [ `KPD_SYM_W-1:0] push_first,
    input  wire [ `KPD_SYM_W-1:0] push_last,
    output wire                   full,
    input  wire                   pop,
    input  wire                   cancel,
    input  wire [ `KPD_CTX_W-1:0] cancel_ctx,
    input  wire [`KPD_SLOT_W-1:0] beat_slot,
    input  wire [ `KPD_SYM_W-1:0] beat_sym,
    output wire                   head_valid,
    output wire                   head_cancelled,
    output wire [ `KPD_CTX_W-1:0] head_ctx,
    output wire [`KPD_SLOT_W-1:0] head_slot,
    output wire [ `KPD_SYM_W-1:0] head_first,
    output wire [ `KPD_SYM_W-1:0] head_last,
    output wire                   beat_in_head,
    output wire                   beat_later,
    output wire                   beat_silent
);

  localparam ENTRIES = 8;
  localparam PTR_W = 3;
  localparam SYMS = 14;

  reg     [    ENTRIES-1:0] valid_reg;
  reg     [    ENTRIES-1:0] cancelled_reg;
  reg     [ `KPD_CTX_W-1:0] ctx_reg          [0:ENTRIES-1];
  reg     [`KPD_SLOT_W-1:0] slot_reg         [0:ENTRIES-1];
  reg     [ `KPD_SYM_W-1:0] first_reg        [0:ENTRIES-1];
  reg     [ `KPD_SYM_W-1:0] last_reg         [0:ENTRIES-1];
  reg     [      PTR_W-1:0] rd_ptr_reg;
  reg     [      PTR_W-1:0] wr_ptr_reg;

  // cancelled symbols of one slot
  reg                       record_valid_reg;
  reg     [`KPD_SLOT_W-1:0] record_slot_reg;
  reg     [       SYMS-1:0] record_mask_reg;

  // last two distinct retired slots
  reg                       recent_valid_reg;
  reg     [`KPD_SLOT_W-1:0] recent_slot_reg;
  reg                       older_valid_reg;
  reg     [`KPD_SLOT_W-1:0] older_slot_reg;

  wire    [    ENTRIES-1:0] entry_covers;
  wire    [    ENTRIES-1:0] entry_cancel_hit;
  wire    [    ENTRIES-1:0] head_onehot;
  reg     [`KPD_SLOT_W-1:0] cancel_slot;
  reg     [ `KPD_SYM_W-1:0] cancel_first;
  reg     [ `KPD_SYM_W-1:0] cancel_last;
  reg     [       SYMS-1:0] cancel_mask;
  wire                      cancel_any;
  wire                      record_hit;
  wire                      older_hit;
  wire    [       SYMS-1:0] beat_sym_bit;
  integer                   index;

  assign full           = valid_reg[wr_ptr_reg];
  assign head_valid     = valid_reg[rd_ptr_reg];
  assign head_cancelled = cancelled_reg[rd_ptr_reg];
  assign head_ctx       = ctx_reg[rd_ptr_reg];
  assign head_slot      = slot_reg[rd_ptr_reg];
  assign head_first     = first_reg[rd_ptr_reg];
  assign head_last      = last_reg[rd_ptr_reg];

  // entry compares
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign entry_covers[entry] = valid_reg[entry] & ~cancelled_reg[entry] &
          (slot_reg[entry] == beat_slot) & (beat_sym >= first_reg[entry]) &
          (beat_sym <= last_reg[entry]);
      assign entry_cancel_hit[entry] = cancel & valid_reg[entry] & (ctx_reg[entry] == cancel_ctx);
      assign head_onehot[entry] = (rd_ptr_reg == entry);
    end
  endgenerate

  assign beat_in_head = |(entry_covers & head_onehot);
  assign beat_later = |(entry_covers & ~head_onehot);

  // silent drops
  assign beat_sym_bit = {{(SYMS - 1) {1'b0}}, 1'b1} << beat_sym;
  assign record_hit   = record_valid_reg & (record_slot_reg == beat_slot) &
      |(record_mask_reg & beat_sym_bit);
  assign older_hit = (older_valid_reg & (older_slot_reg == beat_slot) &
                      ~(head_valid & (head_slot == beat_slot))) |
                     (recent_valid_reg & (recent_slot_reg == beat_slot) &
                      head_valid & (head_slot != beat_slot));
  assign beat_silent = record_hit | older_hit;

  // cancelled entry fields
  assign cancel_any = |entry_cancel_hit;
  always @(*) begin
    cancel_slot  = {`KPD_SLOT_W{1'b0}};
    cancel_first = {`KPD_SYM_W{1'b0}};
    cancel_last  = {`KPD_SYM_W{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (entry_cancel_hit[index]) begin
        cancel_slot  = slot_reg[index];
        cancel_first = first_reg[index];
        cancel_last  = last_reg[index];
      end
    end
    for (index = 0; index < SYMS; index = index + 1) begin
      cancel_mask[index] = (index[`KPD_SYM_W-1:0] >= cancel_first) &
          (index[`KPD_SYM_W-1:0] <= cancel_last);
    end
  end

  // queue
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {ENTRIES{1'b0}};
      cancelled_reg <= {ENTRIES{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      wr_ptr_reg    <= {PTR_W{1'b0}};
    end else begin
      cancelled_reg <= cancelled_reg | entry_cancel_hit;
      if (pop) begin
        valid_reg[rd_ptr_reg] <= 1'b0;
        rd_ptr_reg            <= rd_ptr_reg + 1'b1;
      end
      if (push) begin
        valid_reg[wr_ptr_reg]     <= 1'b1;
        cancelled_reg[wr_ptr_reg] <= 1'b0;
        wr_ptr_reg                <= wr_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      ctx_reg[wr_ptr_reg]   <= push_ctx;
      slot_reg[wr_ptr_reg]  <= push_slot;
      first_reg[wr_ptr_reg] <= push_first;
      last_reg[wr_ptr_reg]  <= push_last;
    end
  end

  // cancel record
  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= 1'b0;
      record_slot_reg  <= {`KPD_SLOT_W{1'b0}};
      record_mask_reg  <= {SYMS{1'b0}};
    end else if (cancel_any) begin
      record_valid_reg <= 1'b1;
      record_slot_reg  <= cancel_slot;
      if (record_valid_reg & (record_slot_reg == cancel_slot)) begin
        record_mask_reg <= record_mask_reg | cancel_mask;
      end else begin
        record_mask_reg <= cancel_mask;
      end
    end
  end

  // retired slots
  always @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_reg <= 1'b0;
      recent_slot_reg  <= {`KPD_SLOT_W{1'b0}};
      older_valid_reg  <= 1'b0;
      older_slot_reg   <= {`KPD_SLOT_W{1'b0}};
    end else if (pop & (~recent_valid_reg | (recent_slot_reg != head_slot))) begin
      recent_valid_reg <= 1'b1;
      recent_slot_reg  <= head_slot;
      older_valid_reg  <= recent_valid_reg;
      older_slot_reg   <= recent_slot_reg;
    end
  end

endmodule
