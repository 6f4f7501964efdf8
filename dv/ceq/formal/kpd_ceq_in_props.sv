// Input harness: whole-PRB release, token order and the credit counter of kpd_ceq_in
`include "kpd_ceq_defs.vh"

module kpd_ceq_in_props (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_axis_re_tvalid,
    input wire [  `KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata,
    input wire [  `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser,
    input wire                             s_axis_re_tlast,
    input wire                             ctrl_enable_pick,
    input wire [                      1:0] cell_enable_pick,
    input wire [                      3:0] antennas_pick,
    input wire [                      3:0] desc_valid_pick,
    input wire [                      3:0] desc_ref_pick,
    input wire [                      3:0] desc_gran_pick,
    input wire [                      7:0] desc_width_pick,
    input wire [                      7:0] desc_dur_pick,
    input wire [                      7:0] desc_bundle_pick,
    input wire [                     63:0] desc_nid_pick,
    input wire [                     47:0] desc_bwp_pick,
    input wire [                     15:0] desc_first_pick,
    input wire [                      7:0] desc_bitmap_pick,
    input wire [                      1:0] commit_pending,
    input wire [                      1:0] update_done,
    input wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_return,
    input wire                             track_pick
);

  // The stream is reduced to cells 0 and 1, slots and symbols 0 and 1,
  // CORESETs 0 and 1 and PRBs 0 to 7. Settings are taken during reset and
  // then held, so descriptors 0, 1, 12 and 13 are the only ones in use.
  localparam TAG_W = 8;
  localparam CREDITS = `KPD_CEQ_FIFO_DEPTH;
  // The framing stage decides a beat's return three cycles after the beat
  // leaves the input register, and the counter takes it a cycle later.
  localparam RETURN_LAG = 3;

  wire                                             ctrl_enable;
  wire    [                                   1:0] cell_enable;
  wire    [                                   3:0] antennas;
  wire    [                                   3:0] desc_valid;
  wire    [                                   3:0] desc_ref;
  wire    [                                   3:0] desc_gran;
  wire    [                                   7:0] desc_width;
  wire    [                                   7:0] desc_dur;
  wire    [                                   7:0] desc_bundle;
  wire    [                                  63:0] desc_nid;
  wire    [                                  47:0] desc_bwp;
  wire    [                                  15:0] desc_first;
  wire    [                                   7:0] desc_bitmap;
  wire    [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active;
  wire    [    `KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_active;
  integer                                          cell_index;

  kpd_ceq_settings u_settings (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_enable_pick(ctrl_enable_pick),
      .cell_enable_pick(cell_enable_pick),
      .antennas_pick   (antennas_pick),
      .desc_valid_pick (desc_valid_pick),
      .desc_ref_pick   (desc_ref_pick),
      .desc_gran_pick  (desc_gran_pick),
      .desc_width_pick (desc_width_pick),
      .desc_dur_pick   (desc_dur_pick),
      .desc_bundle_pick(desc_bundle_pick),
      .desc_nid_pick   (desc_nid_pick),
      .desc_bwp_pick   (desc_bwp_pick),
      .desc_first_pick (desc_first_pick),
      .desc_bitmap_pick(desc_bitmap_pick),
      .ctrl_enable     (ctrl_enable),
      .cell_enable     (cell_enable),
      .antennas        (antennas),
      .desc_valid      (desc_valid),
      .desc_ref        (desc_ref),
      .desc_gran       (desc_gran),
      .desc_width      (desc_width),
      .desc_dur        (desc_dur),
      .desc_bundle     (desc_bundle),
      .desc_nid        (desc_nid),
      .desc_bwp        (desc_bwp),
      .desc_first      (desc_first),
      .desc_bitmap     (desc_bitmap),
      .cell_active     (cell_active),
      .desc_active     (desc_active)
  );

  wire                           s_axis_re_tready;
  wire [                    3:0] commit_take;
  wire                           grp_valid;
  wire                           grp_marker;
  wire                           grp_zero_valid;
  wire [    `KPD_CEQ_CELL_W-1:0] grp_cell;
  wire [    `KPD_CEQ_SLOT_W-1:0] grp_slot;
  wire [     `KPD_CEQ_SYM_W-1:0] grp_symbol;
  wire [     `KPD_CEQ_PRB_W-1:0] grp_prb;
  wire [   `KPD_CEQ_GROUP_W-1:0] grp_group;
  wire [`KPD_CEQ_RE_TDATA_W-1:0] grp_data;
  wire                           grp_run_start;
  wire                           grp_unit_start;
  wire                           grp_unit_end;
  wire                           grp_run_end;
  wire                           grp_adjacent;
  wire                           grp_tlast;
  wire [                    1:0] grp_antennas;
  wire [                    1:0] grp_width;
  wire [  `KPD_CEQ_CREDIT_W-1:0] grp_credit;
  wire                           dmrs_req_valid;
  wire [    `KPD_CEQ_SLOT_W-1:0] dmrs_req_slot;
  wire [     `KPD_CEQ_SYM_W-1:0] dmrs_req_symbol;
  wire [     `KPD_CEQ_NID_W-1:0] dmrs_req_nid;
  wire [      `KPD_CEQ_RB_W-1:0] dmrs_req_rb;
  wire [                    3:0] ev_dropped;
  wire [                    3:0] ev_framing;
  wire [                    3:0] ev_overlap;
  wire [                    3:0] run_open;
  wire [                    3:0] update_pending;

  kpd_ceq_in u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(s_axis_re_tready),
      .s_axis_re_tdata (s_axis_re_tdata),
      .s_axis_re_tuser (s_axis_re_tuser),
      .s_axis_re_tlast (s_axis_re_tlast),
      .ctrl_enable     (ctrl_enable),
      .cell_active     (cell_active),
      .desc_active     (desc_active),
      .commit_pending  ({2'b00, commit_pending}),
      .commit_take     (commit_take),
      .update_done     ({2'b00, update_done}),
      .credit_return   (credit_return),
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
      .grp_credit      (grp_credit),
      .dmrs_req_valid  (dmrs_req_valid),
      .dmrs_req_slot   (dmrs_req_slot),
      .dmrs_req_symbol (dmrs_req_symbol),
      .dmrs_req_nid    (dmrs_req_nid),
      .dmrs_req_rb     (dmrs_req_rb),
      .ev_dropped      (ev_dropped),
      .ev_framing      (ev_framing),
      .ev_overlap      (ev_overlap),
      .run_open        (run_open),
      .update_pending  (update_pending)
  );

  // check internals
  wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_count = u_in.u_entry.credit_reg;

  // beat taken at the port
  wire take = s_axis_re_tvalid & s_axis_re_tready;
  wire beat_in_range = (s_axis_re_tuser[`KPD_CEQ_TU_CELL] < 2) &&
      (s_axis_re_tuser[`KPD_CEQ_TU_SLOT] < 2) && (s_axis_re_tuser[`KPD_CEQ_TU_SYM] < 2) &&
      (s_axis_re_tuser[`KPD_CEQ_TU_CORESET] < 2) && (s_axis_re_tuser[`KPD_CEQ_TU_PRB] < 8);

  // the same beat leaving the input register
  wire beat_go = u_in.u_entry.s0_go;
  wire beat_cell = u_in.u_entry.s0_cell[0];
  wire beat_slot = u_in.u_entry.s0_slot[0];
  wire beat_symbol = u_in.u_entry.s0_symbol[0];
  wire beat_coreset = u_in.u_entry.s0_coreset[0];
  wire [2:0] beat_prb = u_in.u_entry.s0_prb[2:0];
  wire [1:0] beat_group = u_in.u_entry.s0_group;
  wire beat_close = u_in.u_entry.s0_close;
  wire beat_tlast = u_in.u_entry.s0_tlast;
  wire [TAG_W-1:0] beat_tag = {
    u_in.u_entry.s0_data[`KPD_CEQ_RE_TDATA_W-1-:4], u_in.u_entry.s0_data[3:0]
  };

  // reference of the framing
  wire release_prb;
  wire release_marker;
  wire [3:0] item_zero_prb;
  wire [3*TAG_W-1:0] item_tags;
  wire [3:0] items;
  wire [7:0] owed;
  wire [2:0] returned;
  wire ref_run_open;
  wire ref_prb_open;

  kpd_ceq_in_ref #(
      .TAG_W(TAG_W)
  ) u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .reserve       (take),
      .reserve_tlast (s_axis_re_tlast),
      .take          (beat_go),
      .beat_cell     (beat_cell),
      .beat_slot     (beat_slot),
      .beat_symbol   (beat_symbol),
      .beat_coreset  (beat_coreset),
      .beat_prb      (beat_prb),
      .beat_group    (beat_group),
      .beat_run_end  (beat_close),
      .beat_tlast    (beat_tlast),
      .beat_tag      (beat_tag),
      .ctrl_enable   (ctrl_enable),
      .cell_enable   (cell_enable),
      .desc_valid    (desc_valid),
      .desc_first_0  (desc_first[0+:4]),
      .desc_first_1  (desc_first[4+:4]),
      .desc_first_2  (desc_first[8+:4]),
      .desc_first_3  (desc_first[12+:4]),
      .desc_bitmap   (desc_bitmap),
      .grp_valid     (grp_valid),
      .grp_marker    (grp_marker),
      .grp_group     (grp_group),
      .grp_credit    (grp_credit),
      .release_prb   (release_prb),
      .release_marker(release_marker),
      .item_zero_prb (item_zero_prb),
      .item_tags     (item_tags),
      .items         (items),
      .owed          (owed),
      .returned      (returned),
      .run_open      (ref_run_open),
      .prb_open      (ref_prb_open)
  );

  // credits that the packer holds
  reg [7:0] pack_owed;
  always @(posedge clk) begin
    if (!rst_n) pack_owed <= 8'd0;
    else pack_owed <= pack_owed + (grp_valid ? grp_credit : 2'd0) - credit_return;
  end

  // returns decided but not yet in the counter
  wire [7:0] lagged;
  generate
    if (RETURN_LAG == 0) begin : g_no_lag
      assign lagged = 8'd0;
    end else begin : g_lag
      reg     [3*RETURN_LAG-1:0] return_line;
      reg     [             7:0] line_sum;
      integer                    stage;
      always @(posedge clk) begin
        if (!rst_n) return_line <= '0;
        else return_line <= {return_line, returned};
      end
      always @(*) begin
        line_sum = 8'd0;
        for (stage = 0; stage < RETURN_LAG; stage = stage + 1)
        line_sum = line_sum + return_line[3*stage+:3];
      end
      assign lagged = line_sum;
    end
  endgenerate

  // Noise update requests not yet answered. A close reaches the tracker with
  // the token that carries it, and a copy at once.
  reg  [5:0] requests;
  wire [1:0] close_token;
  assign close_token[0] = grp_valid && grp_tlast && (grp_marker || grp_group == 2'd2) &&
      grp_cell == 2'd0;
  assign close_token[1] = grp_valid && grp_tlast && (grp_marker || grp_group == 2'd2) &&
      grp_cell == 2'd1;
  always @(posedge clk) begin
    for (cell_index = 0; cell_index < 2; cell_index = cell_index + 1) begin
      if (!rst_n) requests[3*cell_index+:3] <= 3'd0;
      else
        requests[3*cell_index+:3] <= requests[3*cell_index+:3] + close_token[cell_index] +
            commit_take[cell_index] - update_done[cell_index];
    end
  end

  // tracked item, PRB or close marker, with the items ahead of it
  reg                tracking;
  reg  [        3:0] track_ahead;
  reg  [        1:0] track_sent;
  reg                track_marker;
  reg                track_cell;
  reg                track_slot;
  reg                track_symbol;
  reg                track_coreset;
  reg  [        2:0] track_prb;
  reg  [        3:0] track_zero;
  reg                track_tlast;
  reg  [3*TAG_W-1:0] track_tags;

  wire               item_done = grp_valid & (grp_marker | (grp_group == 2'd2));
  wire               token_start = grp_valid & (grp_marker | (grp_group == 2'd0));
  wire               track_start = (release_prb | release_marker) & track_pick & ~tracking;
  wire               track_turn = tracking & (track_ahead == 4'd0) & grp_valid;
  wire [        1:0] track_desc = {track_cell, track_coreset};

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      track_ahead <= 4'd0;
      track_sent <= 2'd0;
    end else if (track_start) begin
      tracking <= 1'b1;
      track_ahead <= items - item_done;
      track_sent <= 2'd0;
      track_marker <= release_marker;
      track_cell <= beat_cell;
      track_slot <= beat_slot;
      track_symbol <= beat_symbol;
      track_coreset <= beat_coreset;
      track_prb <= beat_prb;
      track_zero <= item_zero_prb;
      track_tlast <= beat_tlast;
      track_tags <= item_tags;
    end else if (tracking && grp_valid) begin
      if (track_ahead != 4'd0) begin
        if (item_done) track_ahead <= track_ahead - 4'd1;
      end else begin
        track_sent <= track_sent + 2'd1;
        if (item_done) tracking <= 1'b0;
      end
    end
  end

  // the tracked item's next token
  wire [12:0] track_rb = desc_ref[track_desc] ?
      {10'd0, track_prb} - {9'd0, desc_first[4*track_desc+:4]} :
      {1'b0, desc_bwp[12*track_desc+:12]} + {10'd0, track_prb};
  wire track_place = (grp_marker == track_marker) && (grp_cell == {1'b0, track_cell}) &&
      (grp_slot == {6'd0, track_slot}) && (grp_symbol == {3'd0, track_symbol});
  wire track_marker_ok = grp_zero_valid && (grp_prb == {5'd0, track_zero}) && grp_tlast;
  wire track_group_ok = (grp_prb == {6'd0, track_prb}) && (grp_group == track_sent) &&
      ({grp_data[`KPD_CEQ_RE_TDATA_W-1-:4], grp_data[3:0]} == track_tags[TAG_W*track_sent+:TAG_W]) &&
      ((track_sent != 2'd2) || (grp_tlast == track_tlast)) &&
      (grp_antennas == antennas[2*track_cell+:2]) &&
      (grp_width == desc_width[2*track_desc+:2]);
  wire track_token_ok = track_place && (track_marker ? track_marker_ok : track_group_ok);
  wire track_dmrs_ok = (dmrs_req_slot == {6'd0, track_slot}) &&
      (dmrs_req_symbol == {3'd0, track_symbol}) &&
      (dmrs_req_nid == desc_nid[16*track_desc+:16]) && (dmrs_req_rb == track_rb);

  // token rules
  wire [2+1+1+9-1:0] grp_key = {grp_cell, grp_slot[0], grp_symbol[0], grp_prb};
  wire [1:0] expect_credit = (grp_marker || (grp_group == 2'd2 && grp_tlast)) ? 2'd2 : 2'd1;
  wire token_form_ok = (!grp_valid || grp_marker || grp_group != 2'd3) &&
      (dmrs_req_valid == (grp_valid && !grp_marker && grp_group == 2'd0));
  wire [7:0] credit_expect = CREDITS[7:0] - pack_owed - owed - lagged;

  // previous cycle, for the restricted form
  reg started = 1'b0;
  reg prev_rst_n;
  reg prev_grp_valid;
  reg prev_grp_marker;
  reg [1:0] prev_grp_group;
  reg [12:0] prev_grp_key;
  reg [1:0] prev_commit_pending;
  reg [1:0] prev_commit_take;
  always @(posedge clk) begin
    started <= 1'b1;
    prev_rst_n <= rst_n;
    prev_grp_valid <= grp_valid;
    prev_grp_marker <= grp_marker;
    prev_grp_group <= grp_group;
    prev_grp_key <= grp_key;
    prev_commit_pending <= commit_pending;
    prev_commit_take <= commit_take[1:0];
  end

  wire prev_group_open = prev_rst_n && prev_grp_valid && !prev_grp_marker &&
      (prev_grp_group != 2'd2);
  wire group_next_ok = grp_valid && !grp_marker && (grp_group == prev_grp_group + 2'd1) &&
      (grp_key == prev_grp_key);
  wire group_late = grp_valid && !grp_marker && (grp_group != 2'd0);

`ifdef FORMAL
  // environment
  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk) !s_axis_re_tvalid || beat_in_range);
  assume property (@(posedge clk) !rst_n || credit_return <= pack_owed);
  assume property (@(posedge clk)
      !rst_n || ((!update_done[0] || requests[2:0] != 3'd0) && (!update_done[1] || requests[5:3] != 3'd0)));
  assume property (@(posedge clk)
      !(rst_n && prev_rst_n) || ((commit_pending | (prev_commit_pending & ~prev_commit_take)) == commit_pending));

  a_token_counted :
  assert property (@(posedge clk) !(rst_n && token_start) || items != 4'd0);
  a_track_token :
  assert property (@(posedge clk) !(rst_n && track_turn) || track_token_ok);
  a_group_next :
  assert property (@(posedge clk) !(rst_n && prev_group_open) || group_next_ok);
  a_group_after :
  assert property (@(posedge clk) !(rst_n && group_late) || prev_group_open);
  a_token_form :
  assert property (@(posedge clk) !rst_n || token_form_ok);
  a_dmrs_request :
  assert property (@(posedge clk)
      !(rst_n && track_turn && !track_marker && track_sent == 2'd0) || track_dmrs_ok);
  a_credit_bound :
  assert property (@(posedge clk) !rst_n || credit_count <= CREDITS);
  a_credit_take :
  assert property (@(posedge clk) !(rst_n && take) || credit_count >= 8'd2);
  a_credit_carry :
  assert property (@(posedge clk) !(rst_n && grp_valid) || grp_credit == expect_credit);
  a_credit_exact :
  assert property (@(posedge clk) !rst_n || credit_count == credit_expect);
`else
  m_beat_range :
  assume property (@(posedge clk) disable iff (!rst_n) s_axis_re_tvalid |-> beat_in_range);
  m_credit_return :
  assume property (@(posedge clk) disable iff (!rst_n) credit_return <= pack_owed);
  m_update_done :
  assume property (@(posedge clk) disable iff (!rst_n)
      (!update_done[0] || requests[2:0] != 3'd0) && (!update_done[1] || requests[5:3] != 3'd0));
  m_commit_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      prev_rst_n |-> (commit_pending | (prev_commit_pending & ~prev_commit_take)) == commit_pending);

  a_token_counted :
  assert property (@(posedge clk) disable iff (!rst_n) token_start |-> items != 4'd0);
  a_track_token :
  assert property (@(posedge clk) disable iff (!rst_n) track_turn |-> track_token_ok);
  a_group_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && grp_group != 2'd2 |=>
      grp_valid && !grp_marker && grp_group == $past(
      grp_group
  ) + 2'd1 && grp_key == $past(
      grp_key
  ));
  a_group_after :
  assert property (@(posedge clk) disable iff (!rst_n) group_late |-> prev_group_open);
  a_token_form :
  assert property (@(posedge clk) disable iff (!rst_n) token_form_ok);
  a_dmrs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_turn && !track_marker && track_sent == 2'd0 |-> track_dmrs_ok);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_count <= CREDITS);
  a_credit_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> credit_count >= 8'd2);
  a_credit_carry :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |-> grp_credit == expect_credit);
  a_credit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) credit_count == credit_expect);
`endif

endmodule
