// Framing stage of kpd_ceq_in: run state, PRB hold and release, events and the release queue
//
// Each beat is checked against its run, written to the data ring when it
// belongs to a good PRB, and removed from the ring again when its PRB breaks
// or turns out to be a copy. A whole PRB is held until the run's next
// released PRB or the run's close, because its unit end, adjacency and run
// end are known only then. Released PRBs and close markers go to a queue in
// stream order, and a marker becomes ready once the finder has its PRB.
`include "kpd_ceq_defs.vh"

module kpd_ceq_in_frame #(
    parameter QUEUE_W = 3
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        f_valid,
    input  wire [ `KPD_CEQ_CELL_W-1:0] f_cell,
    input  wire [ `KPD_CEQ_SLOT_W-1:0] f_slot,
    input  wire [  `KPD_CEQ_SYM_W-1:0] f_symbol,
    input  wire [  `KPD_CEQ_PRB_W-1:0] f_prb,
    input  wire [`KPD_CEQ_GROUP_W-1:0] f_group,
    input  wire                        f_close,
    input  wire                        f_tlast,
    input  wire                        f_first,
    input  wire                        f_key_change,
    input  wire                        f_seq_ok,
    input  wire                        f_clear,
    input  wire                        f_member,
    input  wire                        f_copy,
    input  wire                        f_bundle_start,
    input  wire [   `KPD_CEQ_RB_W-1:0] f_rb,
    input  wire                        f_drop,
    input  wire [  `KPD_CEQ_NID_W-1:0] f_nid,
    input  wire [                 1:0] f_antennas,
    input  wire [                 1:0] f_width,
    input  wire [`KPD_CEQ_SCALE_W-1:0] f_scale_mant,
    input  wire [`KPD_CEQ_SHIFT_W-1:0] f_scale_shift,
    output wire                        ring_write,
    output wire [                 1:0] ring_unwind,
    output wire [                 1:0] drop_credit,
    output wire                        map_set,
    output wire                        map_start_clear,
    output wire                        map_last_clear,
    output wire                        find_valid,
    output wire [         QUEUE_W-1:0] find_tag,
    input  wire                        found_valid,
    input  wire [         QUEUE_W-1:0] found_tag,
    input  wire                        found_zero_valid,
    input  wire [  `KPD_CEQ_PRB_W-1:0] found_prb,
    output wire                        head_valid,
    input  wire                        head_pop,
    output wire                        head_marker,
    output wire                        head_zero_valid,
    output wire [ `KPD_CEQ_CELL_W-1:0] head_cell,
    output wire [ `KPD_CEQ_SLOT_W-1:0] head_slot,
    output wire [  `KPD_CEQ_SYM_W-1:0] head_symbol,
    output wire [  `KPD_CEQ_PRB_W-1:0] head_prb,
    output wire                        head_run_start,
    output wire                        head_unit_start,
    output wire                        head_unit_end,
    output wire                        head_run_end,
    output wire                        head_adjacent,
    output wire                        head_tlast,
    output wire [                 1:0] head_antennas,
    output wire [                 1:0] head_width,
    output wire [`KPD_CEQ_SCALE_W-1:0] head_scale_mant,
    output wire [`KPD_CEQ_SHIFT_W-1:0] head_scale_shift,
    output wire [  `KPD_CEQ_NID_W-1:0] head_nid,
    output wire [   `KPD_CEQ_RB_W-1:0] head_rb,
    output wire [  `KPD_CEQ_CELLS-1:0] ev_dropped,
    output wire [  `KPD_CEQ_CELLS-1:0] ev_framing,
    output wire [  `KPD_CEQ_CELLS-1:0] ev_overlap
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CELL_W = `KPD_CEQ_CELL_W;
  localparam SLOT_W = `KPD_CEQ_SLOT_W;
  localparam SYM_W = `KPD_CEQ_SYM_W;
  localparam PRB_W = `KPD_CEQ_PRB_W;
  localparam NID_W = `KPD_CEQ_NID_W;
  localparam RB_W = `KPD_CEQ_RB_W;
  localparam SCALE_W = `KPD_CEQ_SCALE_W;
  localparam SHIFT_W = `KPD_CEQ_SHIFT_W;
  localparam DEPTH = 1 << QUEUE_W;
  localparam [`KPD_CEQ_GROUP_W-1:0] GROUP_LAST = 2'd2;

  // release record fields
  localparam R_MARKER = 0;
  localparam R_ZERO_VALID = 1;
  localparam R_RUN_START = 2;
  localparam R_UNIT_START = 3;
  localparam R_UNIT_END = 4;
  localparam R_RUN_END = 5;
  localparam R_ADJACENT = 6;
  localparam R_TLAST = 7;
  localparam R_CELL = 8;
  localparam R_SLOT = R_CELL + CELL_W;
  localparam R_SYMBOL = R_SLOT + SLOT_W;
  localparam R_PRB = R_SYMBOL + SYM_W;
  localparam R_ANTENNAS = R_PRB + PRB_W;
  localparam R_WIDTH = R_ANTENNAS + 2;
  localparam R_NID = R_WIDTH + 2;
  localparam R_RB = R_NID + NID_W;
  localparam R_MANT = R_RB + RB_W;
  localparam R_SHIFT = R_MANT + SCALE_W;
  localparam REC_W = R_SHIFT + SHIFT_W;

  // run state
  reg run_drop_reg;
  reg run_broken_reg;
  reg [CELL_W-1:0] run_cell_reg;
  reg [1:0] progress_reg;

  // held PRB
  reg held_valid_reg;
  reg [CELL_W-1:0] held_cell_reg;
  reg [SLOT_W-1:0] held_slot_reg;
  reg [SYM_W-1:0] held_symbol_reg;
  reg [PRB_W-1:0] held_prb_reg;
  reg held_run_start_reg;
  reg held_unit_start_reg;
  reg [1:0] held_antennas_reg;
  reg [1:0] held_width_reg;
  reg [NID_W-1:0] held_nid_reg;
  reg [RB_W-1:0] held_rb_reg;
  reg [SCALE_W-1:0] held_mant_reg;
  reg [SHIFT_W-1:0] held_shift_reg;

  // the key change closes the run before this beat
  wire old_live = ~run_drop_reg & ~run_broken_reg;
  wire key_change = f_valid & f_key_change;
  wire change_framing = key_change & old_live;
  wire [1:0] change_unwind = change_framing ? progress_reg : 2'd0;

  // this beat's run
  wire cur_drop = f_first ? f_drop : run_drop_reg;
  wire cur_broken = f_first ? 1'b0 : run_broken_reg;
  wire [1:0] cur_progress = f_first ? 2'd0 : progress_reg;
  wire cur_held = ~f_first & held_valid_reg;

  // checks
  wire checked = f_valid & ~cur_drop & ~cur_broken;
  wire error = checked & (~f_seq_ok | ~f_member | (f_close & (f_group != GROUP_LAST)));
  wire good = checked & ~error;
  wire whole = good & (f_group == GROUP_LAST);
  wire copy = whole & f_copy;
  wire release_new = whole & ~f_copy;
  wire write = good & ~copy;

  wire [1:0] unwind = change_unwind | (error ? cur_progress : 2'd0) | (copy ? 2'd2 : 2'd0);
  wire beat_credit = f_valid & ~write & ~f_tlast;

  // releases of this cycle: the held PRB, then the new PRB or a marker
  wire adjacent = f_prb == held_prb_reg + 1'b1;
  wire held_by_next = cur_held & release_new;
  wire release_held = (key_change & held_valid_reg) |
      (cur_held & (release_new | error | (copy & f_close)));
  wire held_unit_end = ~held_by_next | ~adjacent | f_bundle_start;
  wire new_now = release_new & f_close;
  wire marker = f_valid & f_tlast & ~release_new;
  wire new_unit_start = ~cur_held | ~adjacent | f_bundle_start;

  // release queue
  reg [REC_W-1:0] queue_reg[0:DEPTH-1];
  reg [DEPTH-1:0] ready_reg;
  reg [QUEUE_W:0] wr_ptr_reg;
  reg [QUEUE_W:0] rd_ptr_reg;

  reg [REC_W-1:0] held_rec;
  reg [REC_W-1:0] new_rec;
  reg [REC_W-1:0] marker_rec;

  always @(*) begin
    held_rec                    = {REC_W{1'b0}};
    held_rec[R_RUN_START]       = held_run_start_reg;
    held_rec[R_UNIT_START]      = held_unit_start_reg;
    held_rec[R_UNIT_END]        = held_unit_end;
    held_rec[R_RUN_END]         = ~held_by_next;
    held_rec[R_ADJACENT]        = held_by_next & adjacent;
    held_rec[R_CELL+:CELL_W]    = held_cell_reg;
    held_rec[R_SLOT+:SLOT_W]    = held_slot_reg;
    held_rec[R_SYMBOL+:SYM_W]   = held_symbol_reg;
    held_rec[R_PRB+:PRB_W]      = held_prb_reg;
    held_rec[R_ANTENNAS+:2]     = held_antennas_reg;
    held_rec[R_WIDTH+:2]        = held_width_reg;
    held_rec[R_NID+:NID_W]      = held_nid_reg;
    held_rec[R_RB+:RB_W]        = held_rb_reg;
    held_rec[R_MANT+:SCALE_W]   = held_mant_reg;
    held_rec[R_SHIFT+:SHIFT_W]  = held_shift_reg;

    new_rec                     = {REC_W{1'b0}};
    new_rec[R_RUN_START]        = ~cur_held;
    new_rec[R_UNIT_START]       = new_unit_start;
    new_rec[R_UNIT_END]         = 1'b1;
    new_rec[R_RUN_END]          = 1'b1;
    new_rec[R_TLAST]            = f_tlast;
    new_rec[R_CELL+:CELL_W]     = f_cell;
    new_rec[R_SLOT+:SLOT_W]     = f_slot;
    new_rec[R_SYMBOL+:SYM_W]    = f_symbol;
    new_rec[R_PRB+:PRB_W]       = f_prb;
    new_rec[R_ANTENNAS+:2]      = f_antennas;
    new_rec[R_WIDTH+:2]         = f_width;
    new_rec[R_NID+:NID_W]       = f_nid;
    new_rec[R_RB+:RB_W]         = f_rb;
    new_rec[R_MANT+:SCALE_W]    = f_scale_mant;
    new_rec[R_SHIFT+:SHIFT_W]   = f_scale_shift;

    marker_rec                  = {REC_W{1'b0}};
    marker_rec[R_MARKER]        = 1'b1;
    marker_rec[R_TLAST]         = 1'b1;
    marker_rec[R_CELL+:CELL_W]  = f_cell;
    marker_rec[R_SLOT+:SLOT_W]  = f_slot;
    marker_rec[R_SYMBOL+:SYM_W] = f_symbol;
  end

  wire                  push_second = release_held & (new_now | marker);
  wire                  push_first = release_held | new_now | marker;
  wire    [  REC_W-1:0] first_rec = release_held ? held_rec : (new_now ? new_rec : marker_rec);
  wire    [  REC_W-1:0] second_rec = new_now ? new_rec : marker_rec;
  wire    [QUEUE_W-1:0] first_slot = wr_ptr_reg[QUEUE_W-1:0];
  wire    [QUEUE_W-1:0] second_slot = first_slot + 1'b1;
  wire    [QUEUE_W-1:0] head_entry = rd_ptr_reg[QUEUE_W-1:0];
  wire                  pop = head_pop;

  integer               entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(QUEUE_W + 1) {1'b0}};
      rd_ptr_reg <= {(QUEUE_W + 1) {1'b0}};
      ready_reg  <= {DEPTH{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{QUEUE_W{1'b0}}, push_first} + {{QUEUE_W{1'b0}}, push_second};
      rd_ptr_reg <= rd_ptr_reg + {{QUEUE_W{1'b0}}, pop};
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (push_first && first_slot == entry[QUEUE_W-1:0]) begin
          ready_reg[entry] <= ~first_rec[R_MARKER];
        end else if (push_second && second_slot == entry[QUEUE_W-1:0]) begin
          ready_reg[entry] <= ~second_rec[R_MARKER];
        end else if (found_valid && found_tag == entry[QUEUE_W-1:0]) begin
          ready_reg[entry] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (push_first && first_slot == entry[QUEUE_W-1:0]) begin
        queue_reg[entry] <= first_rec;
      end else if (push_second && second_slot == entry[QUEUE_W-1:0]) begin
        queue_reg[entry] <= second_rec;
      end else if (found_valid && found_tag == entry[QUEUE_W-1:0]) begin
        queue_reg[entry][R_ZERO_VALID] <= found_zero_valid;
        queue_reg[entry][R_PRB+:PRB_W] <= found_prb;
      end
    end
  end

  assign find_valid = marker;
  assign find_tag   = release_held ? second_slot : first_slot;

  wire [REC_W-1:0] head_rec = queue_reg[head_entry];

  assign head_valid       = (wr_ptr_reg != rd_ptr_reg) & ready_reg[head_entry];
  assign head_marker      = head_rec[R_MARKER];
  assign head_zero_valid  = head_rec[R_ZERO_VALID];
  assign head_cell        = head_rec[R_CELL+:CELL_W];
  assign head_slot        = head_rec[R_SLOT+:SLOT_W];
  assign head_symbol      = head_rec[R_SYMBOL+:SYM_W];
  assign head_prb         = head_rec[R_PRB+:PRB_W];
  assign head_run_start   = head_rec[R_RUN_START];
  assign head_unit_start  = head_rec[R_UNIT_START];
  assign head_unit_end    = head_rec[R_UNIT_END];
  assign head_run_end     = head_rec[R_RUN_END];
  assign head_adjacent    = head_rec[R_ADJACENT];
  assign head_tlast       = head_rec[R_TLAST];
  assign head_antennas    = head_rec[R_ANTENNAS+:2];
  assign head_width       = head_rec[R_WIDTH+:2];
  assign head_nid         = head_rec[R_NID+:NID_W];
  assign head_rb          = head_rec[R_RB+:RB_W];
  assign head_scale_mant  = head_rec[R_MANT+:SCALE_W];
  assign head_scale_shift = head_rec[R_SHIFT+:SHIFT_W];

  // run and hold state
  always @(posedge clk) begin
    if (!rst_n) begin
      run_drop_reg   <= 1'b1;
      run_broken_reg <= 1'b0;
      run_cell_reg   <= {CELL_W{1'b0}};
      progress_reg   <= 2'd0;
      held_valid_reg <= 1'b0;
    end else if (f_valid) begin
      run_drop_reg   <= cur_drop;
      run_broken_reg <= cur_broken | error;
      run_cell_reg   <= f_cell;
      progress_reg   <= (good & ~whole) ? cur_progress + 2'd1 : 2'd0;
      if (release_new && !f_close) held_valid_reg <= 1'b1;
      else if (release_held || f_close || f_first) held_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (f_valid && release_new && !f_close) begin
      held_cell_reg       <= f_cell;
      held_slot_reg       <= f_slot;
      held_symbol_reg     <= f_symbol;
      held_prb_reg        <= f_prb;
      held_run_start_reg  <= ~cur_held;
      held_unit_start_reg <= new_unit_start;
      held_antennas_reg   <= f_antennas;
      held_width_reg      <= f_width;
      held_nid_reg        <= f_nid;
      held_rb_reg         <= f_rb;
      held_mant_reg       <= f_scale_mant;
      held_shift_reg      <= f_scale_shift;
    end
  end

  // events; a key change and an error of the next run can both count a
  // framing error of one cell in one cycle, so the second waits a cycle
  reg     [CELLS-1:0] dropped_reg;
  reg     [CELLS-1:0] framing_reg;
  reg     [CELLS-1:0] framing_wait_reg;
  reg     [CELLS-1:0] overlap_reg;
  reg     [CELLS-1:0] framing_new;
  reg     [CELLS-1:0] framing_both;
  reg                 change_here;
  reg                 error_here;
  integer             cell_index;

  always @(*) begin
    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
      change_here = change_framing & (run_cell_reg == cell_index[CELL_W-1:0]);
      error_here = error & (f_cell == cell_index[CELL_W-1:0]);
      framing_new[cell_index] = change_here | error_here | framing_wait_reg[cell_index];
      framing_both[cell_index] = (change_here & error_here) |
          ((change_here | error_here) & framing_wait_reg[cell_index]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_reg      <= {CELLS{1'b0}};
      framing_reg      <= {CELLS{1'b0}};
      framing_wait_reg <= {CELLS{1'b0}};
      overlap_reg      <= {CELLS{1'b0}};
    end else begin
      for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
        dropped_reg[cell_index] <= f_valid & f_first & f_drop & (f_cell == cell_index[CELL_W-1:0]);
        overlap_reg[cell_index] <= copy & (f_cell == cell_index[CELL_W-1:0]);
      end
      framing_reg      <= framing_new;
      framing_wait_reg <= framing_both;
    end
  end

  assign ev_dropped      = dropped_reg;
  assign ev_framing      = framing_reg;
  assign ev_overlap      = overlap_reg;

  assign ring_write      = write;
  assign ring_unwind     = unwind;
  assign drop_credit     = unwind + {1'b0, beat_credit};
  assign map_set         = release_new;
  assign map_start_clear = f_valid & f_first & f_clear;
  assign map_last_clear  = f_valid & f_tlast;

endmodule
