// Input framing unit of kpd_ceq
//
// Beats are taken one a cycle into an input register, where the first beat
// of a run waits for its cell's outstanding COMMIT copy and noise update.
// Two check stages pick the run's descriptor and test each beat, and the
// framing stage holds every whole PRB until its unit flags are known. The
// released PRBs and close markers leave in stream order as group tokens,
// one a cycle, from a small data ring.
`include "kpd_ceq_defs.vh"

module kpd_ceq_in (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          s_axis_re_tvalid,
    output wire                                          s_axis_re_tready,
    input  wire [               `KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata,
    input  wire [               `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser,
    input  wire                                          s_axis_re_tlast,
    input  wire                                          ctrl_enable,
    input  wire [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active,
    input  wire [    `KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_active,
    input  wire [                    `KPD_CEQ_CELLS-1:0] commit_pending,
    output wire [                    `KPD_CEQ_CELLS-1:0] commit_take,
    input  wire [                    `KPD_CEQ_CELLS-1:0] update_done,
    input  wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SCALE_W-1:0] scale_mant,
    input  wire [   `KPD_CEQ_CELLS*`KPD_CEQ_SHIFT_W-1:0] scale_shift,
    input  wire [             `KPD_CEQ_CREDIT_CNT_W-1:0] credit_return,
    output wire                                          grp_valid,
    output wire                                          grp_marker,
    output wire                                          grp_zero_valid,
    output wire [                   `KPD_CEQ_CELL_W-1:0] grp_cell,
    output wire [                   `KPD_CEQ_SLOT_W-1:0] grp_slot,
    output wire [                    `KPD_CEQ_SYM_W-1:0] grp_symbol,
    output wire [                    `KPD_CEQ_PRB_W-1:0] grp_prb,
    output wire [                  `KPD_CEQ_GROUP_W-1:0] grp_group,
    output wire [               `KPD_CEQ_RE_TDATA_W-1:0] grp_data,
    output wire                                          grp_run_start,
    output wire                                          grp_unit_start,
    output wire                                          grp_unit_end,
    output wire                                          grp_run_end,
    output wire                                          grp_adjacent,
    output wire                                          grp_tlast,
    output wire [                                   1:0] grp_antennas,
    output wire [                                   1:0] grp_width,
    output wire [                  `KPD_CEQ_SCALE_W-1:0] grp_scale_mant,
    output wire [                  `KPD_CEQ_SHIFT_W-1:0] grp_scale_shift,
    output wire [                 `KPD_CEQ_CREDIT_W-1:0] grp_credit,
    output wire                                          dmrs_req_valid,
    output wire [                   `KPD_CEQ_SLOT_W-1:0] dmrs_req_slot,
    output wire [                    `KPD_CEQ_SYM_W-1:0] dmrs_req_symbol,
    output wire [                    `KPD_CEQ_NID_W-1:0] dmrs_req_nid,
    output wire [                     `KPD_CEQ_RB_W-1:0] dmrs_req_rb,
    output wire [                    `KPD_CEQ_CELLS-1:0] ev_dropped,
    output wire [                    `KPD_CEQ_CELLS-1:0] ev_framing,
    output wire [                    `KPD_CEQ_CELLS-1:0] ev_overlap,
    output wire [                    `KPD_CEQ_CELLS-1:0] run_open,
    output wire [                    `KPD_CEQ_CELLS-1:0] update_pending,
    output wire [   `KPD_CEQ_CELLS*`KPD_CEQ_ALPHA_W-1:0] close_alpha
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CFG_W = `KPD_CEQ_CELL_CFG_W;
  localparam QUEUE_W = 3;
  localparam RING_W = 4;

  wire [CELLS-1:0] cell_enable;

  genvar cell_index;
  generate
    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin : g_enable
      assign cell_enable[cell_index] = cell_active[cell_index*CFG_W+`KPD_CEQ_C_ENABLE];
    end
  endgenerate

  // input register
  wire                           s0_go;
  wire [`KPD_CEQ_RE_TDATA_W-1:0] s0_data;
  wire [    `KPD_CEQ_CELL_W-1:0] s0_cell;
  wire [    `KPD_CEQ_SLOT_W-1:0] s0_slot;
  wire [     `KPD_CEQ_SYM_W-1:0] s0_symbol;
  wire [ `KPD_CEQ_CORESET_W-1:0] s0_coreset;
  wire [     `KPD_CEQ_PRB_W-1:0] s0_prb;
  wire [   `KPD_CEQ_GROUP_W-1:0] s0_group;
  wire                           s0_close;
  wire                           s0_tlast;
  wire                           s0_first;
  wire                           s0_key_change;
  wire                           s0_seq_ok;
  wire                           s0_clear;
  wire                           s0_enable;
  wire [                    1:0] drop_credit;

  kpd_ceq_in_entry u_entry (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(s_axis_re_tready),
      .s_axis_re_tdata (s_axis_re_tdata),
      .s_axis_re_tuser (s_axis_re_tuser),
      .s_axis_re_tlast (s_axis_re_tlast),
      .ctrl_enable     (ctrl_enable),
      .cell_enable     (cell_enable),
      .commit_pending  (commit_pending),
      .commit_take     (commit_take),
      .update_done     (update_done),
      .credit_return   (credit_return),
      .drop_credit     (drop_credit),
      .s0_go           (s0_go),
      .s0_data         (s0_data),
      .s0_cell         (s0_cell),
      .s0_slot         (s0_slot),
      .s0_symbol       (s0_symbol),
      .s0_coreset      (s0_coreset),
      .s0_prb          (s0_prb),
      .s0_group        (s0_group),
      .s0_close        (s0_close),
      .s0_tlast        (s0_tlast),
      .s0_first        (s0_first),
      .s0_key_change   (s0_key_change),
      .s0_seq_ok       (s0_seq_ok),
      .s0_clear        (s0_clear),
      .s0_enable       (s0_enable),
      .run_open        (run_open),
      .update_pending  (update_pending)
  );

  // The noise update of a tlast uses the alpha of that moment. A COMMIT copy
  // triggered by the cell's next run can land before the close reaches the
  // tracker, so we keep the alpha here. At most one update of a cell is in
  // flight, because a run's first beat waits for it.
  localparam ALPHA_W = `KPD_CEQ_ALPHA_W;
  wire    [CELLS*ALPHA_W-1:0] active_alpha;
  reg     [      ALPHA_W-1:0] close_alpha_reg[0:CELLS-1];
  integer                     alpha_cell;

  generate
    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin : g_alpha
      // only the alpha field is kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CFG_W-1:0] settings = cell_active[cell_index*CFG_W+:CFG_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign active_alpha[cell_index*ALPHA_W+:ALPHA_W] = settings[`KPD_CEQ_C_ALPHA];
      assign close_alpha[cell_index*ALPHA_W+:ALPHA_W]  = close_alpha_reg[cell_index];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      for (alpha_cell = 0; alpha_cell < CELLS; alpha_cell = alpha_cell + 1) begin
        close_alpha_reg[alpha_cell] <= {ALPHA_W{1'b0}};
      end
    end else if (s0_go && s0_tlast) begin
      close_alpha_reg[s0_cell] <= active_alpha[s0_cell*ALPHA_W+:ALPHA_W];
    end
  end

  // check stages
  wire [    `KPD_CEQ_CELL_W-1:0] map_read_cell;
  wire [     `KPD_CEQ_PRB_W-1:0] map_read_prb;
  wire                           map_read_bit;
  wire                           f_valid;
  wire [`KPD_CEQ_RE_TDATA_W-1:0] f_data;
  wire [    `KPD_CEQ_CELL_W-1:0] f_cell;
  wire [    `KPD_CEQ_SLOT_W-1:0] f_slot;
  wire [     `KPD_CEQ_SYM_W-1:0] f_symbol;
  wire [     `KPD_CEQ_PRB_W-1:0] f_prb;
  wire [   `KPD_CEQ_GROUP_W-1:0] f_group;
  wire                           f_close;
  wire                           f_tlast;
  wire                           f_first;
  wire                           f_key_change;
  wire                           f_seq_ok;
  wire                           f_clear;
  wire                           f_member;
  wire                           f_copy;
  wire                           f_bundle_start;
  wire [      `KPD_CEQ_RB_W-1:0] f_rb;
  wire                           f_drop;
  wire [     `KPD_CEQ_NID_W-1:0] f_nid;
  wire [                    1:0] f_antennas;
  wire [                    1:0] f_width;
  wire [   `KPD_CEQ_SCALE_W-1:0] f_scale_mant;
  wire [   `KPD_CEQ_SHIFT_W-1:0] f_scale_shift;

  kpd_ceq_in_check u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .s0_enable     (s0_enable),
      .cell_active   (cell_active),
      .desc_active   (desc_active),
      .scale_mant    (scale_mant),
      .scale_shift   (scale_shift),
      .s0_go         (s0_go),
      .s0_data       (s0_data),
      .s0_cell       (s0_cell),
      .s0_slot       (s0_slot),
      .s0_symbol     (s0_symbol),
      .s0_coreset    (s0_coreset),
      .s0_prb        (s0_prb),
      .s0_group      (s0_group),
      .s0_close      (s0_close),
      .s0_tlast      (s0_tlast),
      .s0_first      (s0_first),
      .s0_key_change (s0_key_change),
      .s0_seq_ok     (s0_seq_ok),
      .s0_clear      (s0_clear),
      .map_read_cell (map_read_cell),
      .map_read_prb  (map_read_prb),
      .map_read_bit  (map_read_bit),
      .f_valid       (f_valid),
      .f_data        (f_data),
      .f_cell        (f_cell),
      .f_slot        (f_slot),
      .f_symbol      (f_symbol),
      .f_prb         (f_prb),
      .f_group       (f_group),
      .f_close       (f_close),
      .f_tlast       (f_tlast),
      .f_first       (f_first),
      .f_key_change  (f_key_change),
      .f_seq_ok      (f_seq_ok),
      .f_clear       (f_clear),
      .f_member      (f_member),
      .f_copy        (f_copy),
      .f_bundle_start(f_bundle_start),
      .f_rb          (f_rb),
      .f_drop        (f_drop),
      .f_nid         (f_nid),
      .f_antennas    (f_antennas),
      .f_width       (f_width),
      .f_scale_mant  (f_scale_mant),
      .f_scale_shift (f_scale_shift)
  );

  // framing stage and release queue
  wire                        ring_write;
  wire [                 1:0] ring_unwind;
  wire                        map_set;
  wire                        map_start_clear;
  wire                        map_last_clear;
  wire                        find_valid;
  wire [         QUEUE_W-1:0] find_tag;
  wire                        found_valid;
  wire [         QUEUE_W-1:0] found_tag;
  wire                        found_zero_valid;
  wire [  `KPD_CEQ_PRB_W-1:0] found_prb;
  wire                        head_valid;
  wire                        head_pop;
  wire                        head_marker;
  wire                        head_zero_valid;
  wire [ `KPD_CEQ_CELL_W-1:0] head_cell;
  wire [ `KPD_CEQ_SLOT_W-1:0] head_slot;
  wire [  `KPD_CEQ_SYM_W-1:0] head_symbol;
  wire [  `KPD_CEQ_PRB_W-1:0] head_prb;
  wire                        head_run_start;
  wire                        head_unit_start;
  wire                        head_unit_end;
  wire                        head_run_end;
  wire                        head_adjacent;
  wire                        head_tlast;
  wire [                 1:0] head_antennas;
  wire [                 1:0] head_width;
  wire [`KPD_CEQ_SCALE_W-1:0] head_scale_mant;
  wire [`KPD_CEQ_SHIFT_W-1:0] head_scale_shift;
  wire [  `KPD_CEQ_NID_W-1:0] head_nid;
  wire [   `KPD_CEQ_RB_W-1:0] head_rb;

  kpd_ceq_in_frame #(
      .QUEUE_W(QUEUE_W)
  ) u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .f_valid         (f_valid),
      .f_cell          (f_cell),
      .f_slot          (f_slot),
      .f_symbol        (f_symbol),
      .f_prb           (f_prb),
      .f_group         (f_group),
      .f_close         (f_close),
      .f_tlast         (f_tlast),
      .f_first         (f_first),
      .f_key_change    (f_key_change),
      .f_seq_ok        (f_seq_ok),
      .f_clear         (f_clear),
      .f_member        (f_member),
      .f_copy          (f_copy),
      .f_bundle_start  (f_bundle_start),
      .f_rb            (f_rb),
      .f_drop          (f_drop),
      .f_nid           (f_nid),
      .f_antennas      (f_antennas),
      .f_width         (f_width),
      .f_scale_mant    (f_scale_mant),
      .f_scale_shift   (f_scale_shift),
      .ring_write      (ring_write),
      .ring_unwind     (ring_unwind),
      .drop_credit     (drop_credit),
      .map_set         (map_set),
      .map_start_clear (map_start_clear),
      .map_last_clear  (map_last_clear),
      .find_valid      (find_valid),
      .find_tag        (find_tag),
      .found_valid     (found_valid),
      .found_tag       (found_tag),
      .found_zero_valid(found_zero_valid),
      .found_prb       (found_prb),
      .head_valid      (head_valid),
      .head_pop        (head_pop),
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
      .ev_dropped      (ev_dropped),
      .ev_framing      (ev_framing),
      .ev_overlap      (ev_overlap)
  );

  // bitmaps and marker PRB finder
  kpd_ceq_in_bitmap #(
      .TAG_W(QUEUE_W)
  ) u_bitmap (
      .clk             (clk),
      .rst_n           (rst_n),
      .set_valid       (map_set),
      .set_cell        (f_cell),
      .set_prb         (f_prb),
      .start_clear     (map_start_clear),
      .last_clear      (map_last_clear),
      .clear_cell      (f_cell),
      .read_cell       (map_read_cell),
      .read_prb        (map_read_prb),
      .read_bit        (map_read_bit),
      .find_valid      (find_valid),
      .find_tag        (find_tag),
      .found_valid     (found_valid),
      .found_tag       (found_tag),
      .found_zero_valid(found_zero_valid),
      .found_prb       (found_prb)
  );

  // ring and tokens
  kpd_ceq_in_out #(
      .RING_W(RING_W)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_write      (ring_write),
      .ring_unwind     (ring_unwind),
      .ring_data       (f_data),
      .head_valid      (head_valid),
      .head_pop        (head_pop),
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
      .grp_valid       (grp_valid),
      .grp_marker      (grp_marker),
      .grp_zero_valid  (grp_zero_valid),
      .grp_cell        (grp_cell),
      .grp_slot        (grp_slot),
      .grp_symbol      (grp_symbol),
      .grp_prb         (grp_prb),
      .grp_group       (grp_group),
      .grp_data        (grp_data),
      .grp_run_start   (grp_run_start),
      .grp_unit_start  (grp_unit_start),
      .grp_unit_end    (grp_unit_end),
      .grp_run_end     (grp_run_end),
      .grp_adjacent    (grp_adjacent),
      .grp_tlast       (grp_tlast),
      .grp_antennas    (grp_antennas),
      .grp_width       (grp_width),
      .grp_scale_mant  (grp_scale_mant),
      .grp_scale_shift (grp_scale_shift),
      .grp_credit      (grp_credit),
      .dmrs_req_valid  (dmrs_req_valid),
      .dmrs_req_slot   (dmrs_req_slot),
      .dmrs_req_symbol (dmrs_req_symbol),
      .dmrs_req_nid    (dmrs_req_nid),
      .dmrs_req_rb     (dmrs_req_rb)
  );

endmodule
