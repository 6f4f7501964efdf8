// Published windows of one cell and the beat classification against them
//
// Every context of the cell has its own entry, so a publish never waits for
// another window and a cancel simply clears its entry. An age matrix keeps
// the publish order, and the head, the open window, is the oldest valid
// entry. The cell also remembers the cancelled symbols of its last two slots
// with a cancel, and its last two retired slots, which lets late beats for
// them be dropped without an error.
`include "kpd_defs.vh"

module kpd_llrbuf_window (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push,
    input  wire [ `KPD_CTX_W-1:0] push_ctx,
    input  wire [`KPD_SLOT_W-1:0] push_slot,
    input  wire [ `KPD_SYM_W-1:0] push_first,
    input  wire [ `KPD_SYM_W-1:0] push_last,
    output wire                   busy,
    input  wire                   pop,
    input  wire                   cancel,
    input  wire [ `KPD_CTX_W-1:0] cancel_ctx,
    input  wire [`KPD_SLOT_W-1:0] beat_slot,
    input  wire [ `KPD_SYM_W-1:0] beat_sym,
    output reg  [ `KPD_CTX_W-1:0] head_ctx,
    output reg  [ `KPD_SYM_W-1:0] head_first,
    output wire                   head_cancel,
    output wire                   beat_in_head,
    output wire                   beat_at_last,
    output wire                   beat_later,
    output wire                   beat_silent
);

  localparam ENTRIES = `KPD_CTX_PER_CELL;
  localparam SYMS = 14;
  localparam RECORDS = 2;

  reg     [    ENTRIES-1:0] valid_reg;
  reg     [`KPD_SLOT_W-1:0] slot_reg          [0:ENTRIES-1];
  reg     [ `KPD_SYM_W-1:0] first_reg         [0:ENTRIES-1];
  reg     [ `KPD_SYM_W-1:0] last_reg          [0:ENTRIES-1];
  // older_reg[i] has bit j set when entry j was published before entry i
  reg     [    ENTRIES-1:0] older_reg         [0:ENTRIES-1];

  // cancelled symbols, one record per slot
  reg     [    RECORDS-1:0] record_valid_reg;
  reg     [`KPD_SLOT_W-1:0] record_slot_reg   [0:RECORDS-1];
  reg     [       SYMS-1:0] record_mask_reg   [0:RECORDS-1];
  reg                       record_newest_reg;

  // last two distinct retired slots, and a pop still to be entered
  reg                       recent_valid_reg;
  reg     [`KPD_SLOT_W-1:0] recent_slot_reg;
  reg                       older_valid_reg;
  reg     [`KPD_SLOT_W-1:0] older_slot_reg;
  reg                       retire_reg;
  reg     [`KPD_SLOT_W-1:0] retire_slot_reg;
  wire                      retire_new;
  wire                      seen_recent_valid;
  wire    [`KPD_SLOT_W-1:0] seen_recent_slot;
  wire                      seen_older_valid;
  wire    [`KPD_SLOT_W-1:0] seen_older_slot;

  wire                      head_valid;
  wire    [    ENTRIES-1:0] head_onehot;
  wire    [    ENTRIES-1:0] entry_covers;
  wire    [    ENTRIES-1:0] entry_past;
  wire    [    ENTRIES-1:0] entry_at_last;
  wire    [    ENTRIES-1:0] cancel_hit;
  reg     [`KPD_SLOT_W-1:0] head_slot;
  wire    [`KPD_SLOT_W-1:0] cancel_slot;
  wire    [ `KPD_SYM_W-1:0] cancel_first;
  wire    [ `KPD_SYM_W-1:0] cancel_last;
  reg     [       SYMS-1:0] cancel_mask;
  wire                      cancel_any;
  wire    [    RECORDS-1:0] record_hit;
  wire    [    RECORDS-1:0] record_match;
  wire    [    RECORDS-1:0] record_write;
  wire                      older_hit;
  wire    [       SYMS-1:0] beat_sym_bit;
  integer                   index;

  assign busy = valid_reg[push_ctx];
  assign head_valid = |valid_reg;

  // entry compares and the oldest valid entry
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign head_onehot[entry] = valid_reg[entry] & ~|(valid_reg & older_reg[entry]);
      assign entry_covers[entry] = valid_reg[entry] & (slot_reg[entry] == beat_slot) &
          (beat_sym >= first_reg[entry]) & (beat_sym <= last_reg[entry]);
      assign entry_past[entry] = (slot_reg[entry] == beat_slot) & (beat_sym > last_reg[entry]);
      assign entry_at_last[entry] = (beat_sym == last_reg[entry]);
      assign cancel_hit[entry] = cancel & valid_reg[entry] & (cancel_ctx == entry);
    end
  endgenerate

  // head fields
  always @(*) begin
    head_ctx   = {`KPD_CTX_W{1'b0}};
    head_slot  = {`KPD_SLOT_W{1'b0}};
    head_first = {`KPD_SYM_W{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      head_ctx   = head_ctx | ({`KPD_CTX_W{head_onehot[index]}} & index[`KPD_CTX_W-1:0]);
      head_slot  = head_slot | ({`KPD_SLOT_W{head_onehot[index]}} & slot_reg[index]);
      head_first = head_first | ({`KPD_SYM_W{head_onehot[index]}} & first_reg[index]);
    end
  end

  // beat against the head and the later windows
  assign head_cancel  = |(cancel_hit & head_onehot);
  assign beat_in_head = |(entry_covers & head_onehot);
  assign beat_at_last = |(entry_at_last & head_onehot);
  assign beat_later   = |(entry_covers & ~head_onehot) | |(entry_past & head_onehot);

  // silent drops
  assign beat_sym_bit = {{(SYMS - 1) {1'b0}}, 1'b1} << beat_sym;
  genvar record;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record_hit
      assign record_hit[record] = record_valid_reg[record] &
          (record_slot_reg[record] == beat_slot) & |(record_mask_reg[record] & beat_sym_bit);
    end
  endgenerate
  assign older_hit = (seen_older_valid & (seen_older_slot == beat_slot) &
                      ~(head_valid & (head_slot == beat_slot))) |
                     (seen_recent_valid & (seen_recent_slot == beat_slot) &
                      head_valid & (head_slot != beat_slot));
  assign beat_silent = |record_hit | older_hit;

  // cancelled entry fields
  assign cancel_any = |cancel_hit;
  assign cancel_slot = slot_reg[cancel_ctx];
  assign cancel_first = first_reg[cancel_ctx];
  assign cancel_last = last_reg[cancel_ctx];
  always @(*) begin
    for (index = 0; index < SYMS; index = index + 1) begin
      cancel_mask[index] = (index[`KPD_SYM_W-1:0] >= cancel_first) &
          (index[`KPD_SYM_W-1:0] <= cancel_last);
    end
  end

  // entries
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_state
      wire push_this;
      wire pop_this;

      assign push_this = push & (push_ctx == entry);
      assign pop_this  = pop & head_onehot[entry];

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[entry] <= 1'b0;
          older_reg[entry] <= {ENTRIES{1'b0}};
        end else begin
          if (push_this) begin
            valid_reg[entry] <= 1'b1;
          end else if (cancel_hit[entry] | pop_this) begin
            valid_reg[entry] <= 1'b0;
          end
          if (push_this) begin
            older_reg[entry] <= ~({{(ENTRIES - 1) {1'b0}}, 1'b1} << entry);
          end else if (push) begin
            older_reg[entry][push_ctx] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (push_this) begin
          slot_reg[entry]  <= push_slot;
          first_reg[entry] <= push_first;
          last_reg[entry]  <= push_last;
        end
      end
    end
  endgenerate

  // cancel records
  // A cancel joins the record of its own slot, or else replaces the record
  // that was written less recently than record_newest_reg. Cancels come in
  // slot order, so the two newest slots with a cancel are kept. The reset
  // value 1 sends the first cancel to record 0.
  // The slot compares run on the entries, ahead of the cancel, because the
  // cancel context arrives late from its port and must only pick a result.
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record_match
      wire [ENTRIES-1:0] entry_in_record;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        assign entry_in_record[entry] = (slot_reg[entry] == record_slot_reg[record]);
      end
      assign record_match[record] = record_valid_reg[record] & |(cancel_hit & entry_in_record);
    end
  endgenerate

  assign record_write[0] = record_match[0] | (~record_match[1] & record_newest_reg);
  assign record_write[1] = record_match[1] | (~record_match[0] & ~record_newest_reg);

  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record
      always @(posedge clk) begin
        if (!rst_n) begin
          record_valid_reg[record] <= 1'b0;
          record_slot_reg[record]  <= {`KPD_SLOT_W{1'b0}};
          record_mask_reg[record]  <= {SYMS{1'b0}};
        end else if (cancel_any & record_write[record]) begin
          record_valid_reg[record] <= 1'b1;
          record_slot_reg[record]  <= cancel_slot;
          if (record_match[record]) begin
            record_mask_reg[record] <= record_mask_reg[record] | cancel_mask;
          end else begin
            record_mask_reg[record] <= cancel_mask;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      record_newest_reg <= 1'b1;
    end else if (cancel_any) begin
      record_newest_reg <= record_write[1];
    end
  end

  // Retired slots are entered one cycle after the pop, which keeps the late
  // pop off their enables. The beat of that cycle sees them as already entered.
  assign retire_new = retire_reg & (~recent_valid_reg | (recent_slot_reg != retire_slot_reg));
  assign seen_recent_valid = recent_valid_reg | retire_new;
  assign seen_recent_slot = retire_new ? retire_slot_reg : recent_slot_reg;
  assign seen_older_valid = retire_new ? recent_valid_reg : older_valid_reg;
  assign seen_older_slot = retire_new ? recent_slot_reg : older_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_reg      <= 1'b0;
      retire_slot_reg <= {`KPD_SLOT_W{1'b0}};
    end else begin
      retire_reg      <= pop;
      retire_slot_reg <= head_slot;
    end
  end

  // retired slots
  always @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_reg <= 1'b0;
      recent_slot_reg  <= {`KPD_SLOT_W{1'b0}};
      older_valid_reg  <= 1'b0;
      older_slot_reg   <= {`KPD_SLOT_W{1'b0}};
    end else if (retire_new) begin
      recent_valid_reg <= 1'b1;
      recent_slot_reg  <= retire_slot_reg;
      older_valid_reg  <= recent_valid_reg;
      older_slot_reg   <= recent_slot_reg;
    end
  end

endmodule
