// Order harness: kpd_ceq_in, a fixed-delay datapath and kpd_ceq_pack, output order, FIFO and credits
`include "kpd_ceq_defs.vh"

module kpd_ceq_order_props (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           s_axis_re_tvalid,
    input wire [`KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata,
    input wire [`KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser,
    input wire                           s_axis_re_tlast,
    input wire                           ctrl_enable_pick,
    input wire [                    1:0] cell_enable_pick,
    input wire [                    3:0] antennas_pick,
    input wire [                    3:0] desc_valid_pick,
    input wire [                    3:0] desc_ref_pick,
    input wire [                    3:0] desc_gran_pick,
    input wire [                    7:0] desc_width_pick,
    input wire [                    7:0] desc_dur_pick,
    input wire [                    7:0] desc_bundle_pick,
    input wire [                   63:0] desc_nid_pick,
    input wire [                   47:0] desc_bwp_pick,
    input wire [                   15:0] desc_first_pick,
    input wire [                    7:0] desc_bitmap_pick,
    input wire [                    1:0] commit_pending,
    input wire [                    1:0] update_done,
    input wire                           m_axis_llr_tready,
    input wire                           track_pick
);

  // The stream is reduced as in the input harness. One token is followed
  // from kpd_ceq_in to the LLR port, and only its LLRs carry a tag, so every
  // other payload RE must leave as zero.
  localparam TAG_W = 8;
  localparam RES_W = `KPD_CEQ_FIFO_ADDR_W + 5;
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

  wire                             s_axis_re_tready;
  wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_return;
  wire [                      3:0] commit_take;
  wire                             grp_valid;
  wire                             grp_marker;
  wire                             grp_zero_valid;
  wire [      `KPD_CEQ_CELL_W-1:0] grp_cell;
  wire [      `KPD_CEQ_SLOT_W-1:0] grp_slot;
  wire [       `KPD_CEQ_SYM_W-1:0] grp_symbol;
  wire [       `KPD_CEQ_PRB_W-1:0] grp_prb;
  wire [     `KPD_CEQ_GROUP_W-1:0] grp_group;
  wire [  `KPD_CEQ_RE_TDATA_W-1:0] grp_data;
  wire                             grp_run_start;
  wire                             grp_unit_start;
  wire                             grp_unit_end;
  wire                             grp_run_end;
  wire                             grp_adjacent;
  wire                             grp_tlast;
  wire [                      1:0] grp_antennas;
  wire [                      1:0] grp_width;
  wire [    `KPD_CEQ_CREDIT_W-1:0] grp_credit;
  wire                             dmrs_req_valid;
  wire [      `KPD_CEQ_SLOT_W-1:0] dmrs_req_slot;
  wire [       `KPD_CEQ_SYM_W-1:0] dmrs_req_symbol;
  wire [       `KPD_CEQ_NID_W-1:0] dmrs_req_nid;
  wire [        `KPD_CEQ_RB_W-1:0] dmrs_req_rb;
  wire [                      3:0] ev_dropped;
  wire [                      3:0] ev_framing;
  wire [                      3:0] ev_overlap;
  wire [                      3:0] run_open;
  wire [                      3:0] update_pending;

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
  wire [`KPD_CEQ_FIFO_ADDR_W:0] ram_level = u_pack.ram_count_reg;
  wire [2:0] write_level = u_pack.write_buffer_count_reg;
  wire [2:0] read_level = u_pack.read_buffer_count_reg;
  wire [2:0] fill_level = u_pack.fill_count_reg;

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

  // datapath stand-in, the tracked token alone carries a tag
  wire                             eq_valid;
  wire                             eq_marker;
  wire                             eq_zero_valid;
  wire [      `KPD_CEQ_CELL_W-1:0] eq_cell;
  wire [      `KPD_CEQ_SLOT_W-1:0] eq_slot;
  wire [       `KPD_CEQ_SYM_W-1:0] eq_symbol;
  wire [       `KPD_CEQ_PRB_W-1:0] eq_prb;
  wire [     `KPD_CEQ_GROUP_W-1:0] eq_group;
  wire                             eq_run_end;
  wire                             eq_adjacent;
  wire                             eq_tlast;
  wire [    `KPD_CEQ_CREDIT_W-1:0] eq_credit;
  wire [`KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr;
  wire                             track_start;

  kpd_ceq_datapath_stub u_datapath (
      .clk           (clk),
      .rst_n         (rst_n),
      .grp_valid     (grp_valid),
      .grp_marker    (grp_marker),
      .grp_zero_valid(grp_zero_valid),
      .grp_cell      (grp_cell),
      .grp_slot      (grp_slot),
      .grp_symbol    (grp_symbol),
      .grp_prb       (grp_prb),
      .grp_group     (grp_group),
      .grp_run_end   (grp_run_end),
      .grp_adjacent  (grp_adjacent),
      .grp_tlast     (grp_tlast),
      .grp_credit    (grp_credit),
      .grp_tag       (track_start ? grp_data[5:0] : 6'd0),
      .eq_valid      (eq_valid),
      .eq_marker     (eq_marker),
      .eq_zero_valid (eq_zero_valid),
      .eq_cell       (eq_cell),
      .eq_slot       (eq_slot),
      .eq_symbol     (eq_symbol),
      .eq_prb        (eq_prb),
      .eq_group      (eq_group),
      .eq_run_end    (eq_run_end),
      .eq_adjacent   (eq_adjacent),
      .eq_tlast      (eq_tlast),
      .eq_credit     (eq_credit),
      .eq_llr        (eq_llr)
  );

  wire                            m_axis_llr_tvalid;
  wire [`KPD_CEQ_LLR_TDATA_W-1:0] m_axis_llr_tdata;
  wire [`KPD_CEQ_LLR_TUSER_W-1:0] m_axis_llr_tuser;
  wire                            m_axis_llr_tlast;

  kpd_ceq_pack u_pack (
      .clk              (clk),
      .rst_n            (rst_n),
      .eq_valid         (eq_valid),
      .eq_marker        (eq_marker),
      .eq_zero_valid    (eq_zero_valid),
      .eq_cell          (eq_cell),
      .eq_slot          (eq_slot),
      .eq_symbol        (eq_symbol),
      .eq_prb           (eq_prb),
      .eq_group         (eq_group),
      .eq_run_end       (eq_run_end),
      .eq_adjacent      (eq_adjacent),
      .eq_tlast         (eq_tlast),
      .eq_credit        (eq_credit),
      .eq_llr           (eq_llr),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .credit_return    (credit_return)
  );

  // credits carried past kpd_ceq_in and not yet returned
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

  // payload REs released by kpd_ceq_in and not yet sent
  wire handshake = m_axis_llr_tvalid & m_axis_llr_tready;
  wire [3:0] out_nre = m_axis_llr_tuser[`KPD_CEQ_LU_NRE];
  wire [3:0] out_re = m_axis_llr_tuser[`KPD_CEQ_LU_RE];
  wire [3:0] token_res = !grp_valid ? 4'd0 : !grp_marker ? 4'd3 : grp_zero_valid ? 4'd9 : 4'd0;
  reg [RES_W-1:0] pending_res;
  always @(posedge clk) begin
    if (!rst_n) pending_res <= '0;
    else pending_res <= pending_res + token_res - (handshake ? out_nre : 4'd0);
  end

  // tracked token: REs still ahead of it and its own REs not yet sent
  reg             tracking;
  reg [RES_W-1:0] track_skip;
  reg [      3:0] track_left;
  reg [      3:0] track_total;
  reg [      3:0] track_base;
  reg [      8:0] track_prb;
  reg             track_cell;
  reg             track_slot;
  reg             track_symbol;
  reg             track_close;
  reg [      5:0] track_tag;

  assign track_start = grp_valid & (token_res != 4'd0) & track_pick & ~tracking;

  // lanes of this beat that hold the tracked token's REs
  reg     [      7:0] lane_mine;
  reg     [      7:0] lane_ok;
  reg     [      3:0] lane_index;
  wire    [RES_W-1:0] track_end = track_skip + track_left;
  integer             lane;
  always @(*) begin
    lane_mine = 8'd0;
    lane_ok   = 8'd0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_index = 4'(lane) - track_skip[3:0] + track_total - track_left;
      lane_mine[lane] = tracking && lane < out_nre && lane >= track_skip && lane < track_end;
      if (lane >= out_nre)
        lane_ok[lane] = m_axis_llr_tdata[12*lane] == 1'b0 && m_axis_llr_tdata[12*lane+6] == 1'b0;
      else if (lane_mine[lane] && track_total == 4'd3)
        lane_ok[lane] = m_axis_llr_tdata[12*lane] == track_tag[2*lane_index[1:0]] &&
            m_axis_llr_tdata[12*lane+6] == track_tag[2*lane_index[1:0]+1];
      else lane_ok[lane] = m_axis_llr_tdata[12*lane] == 1'b0 && m_axis_llr_tdata[12*lane+6] == 1'b0;
    end
  end

  wire [3:0] first_index = track_total - track_left;
  wire beat_mine = |lane_mine;
  wire beat_last_mine = beat_mine && track_end <= out_nre;
  wire place_ok = !beat_mine || (m_axis_llr_tuser[`KPD_CEQ_LU_CELL] == {1'b0, track_cell} &&
      m_axis_llr_tuser[`KPD_CEQ_LU_SLOT] == {6'd0, track_slot} &&
      m_axis_llr_tuser[`KPD_CEQ_LU_SYM] == {3'd0, track_symbol});
  wire head_ok = !(tracking && track_skip == '0) ||
      (m_axis_llr_tuser[`KPD_CEQ_LU_REG] == track_prb && out_re == track_base + first_index);
  wire close_ok = !beat_last_mine ||
      (track_close ? (m_axis_llr_tlast && track_end == out_nre) :
       (track_end != out_nre || !m_axis_llr_tlast));
  wire out_track_ok = place_ok && head_ok && close_ok && (&lane_ok);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking   <= 1'b0;
      track_skip <= '0;
      track_left <= 4'd0;
    end else if (track_start) begin
      tracking <= 1'b1;
      track_skip <= pending_res - (handshake ? out_nre : 4'd0);
      track_left <= token_res;
      track_total <= token_res;
      track_base <= grp_marker ? 4'd0 : {1'b0, grp_group, 1'b0} + {2'b00, grp_group};
      track_prb <= grp_prb;
      track_cell <= grp_cell[0];
      track_slot <= grp_slot[0];
      track_symbol <= grp_symbol[0];
      track_close <= grp_tlast && (grp_marker || grp_group == 2'd2);
      track_tag <= grp_marker ? 6'd0 : grp_data[5:0];
    end else if (tracking && handshake) begin
      if (track_skip >= out_nre) begin
        track_skip <= track_skip - out_nre;
      end else begin
        track_skip <= '0;
        if (track_end <= out_nre) tracking <= 1'b0;
        else track_left <= track_left - (out_nre - track_skip[3:0]);
      end
    end
  end

  // drained: nothing in the stand-in, the packer or the port for two cycles
  wire quiet = !grp_valid && !eq_valid && !u_datapath.valid_reg && !m_axis_llr_tvalid &&
      ram_level == '0 && write_level == 3'd0 && read_level == 3'd0 && fill_level == 3'd0;
  wire [7:0] credit_expect = CREDITS[7:0] - pack_owed - owed - lagged;

  // previous cycle, for the restricted form
  reg started = 1'b0;
  reg prev_rst_n;
  reg [1:0] prev_commit_pending;
  reg [1:0] prev_commit_take;
  reg prev_stall;
  reg [`KPD_CEQ_LLR_TDATA_W-1:0] prev_tdata;
  reg [`KPD_CEQ_LLR_TUSER_W-1:0] prev_tuser;
  reg prev_tlast;
  reg prev_quiet;
  always @(posedge clk) begin
    started <= 1'b1;
    prev_rst_n <= rst_n;
    prev_commit_pending <= commit_pending;
    prev_commit_take <= commit_take[1:0];
    prev_stall <= m_axis_llr_tvalid & ~m_axis_llr_tready;
    prev_tdata <= m_axis_llr_tdata;
    prev_tuser <= m_axis_llr_tuser;
    prev_tlast <= m_axis_llr_tlast;
    prev_quiet <= quiet;
  end

  wire fifo_ok = ram_level <= CREDITS && write_level <= 3'd4 && read_level <= 3'd4;
  wire out_form_ok = out_nre != 4'd0 && out_nre <= 4'd8;

`ifdef FORMAL
  // environment
  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk) !s_axis_re_tvalid || beat_in_range);
  assume property (@(posedge clk)
      !rst_n || ((!update_done[0] || requests[2:0] != 3'd0) && (!update_done[1] || requests[5:3] != 3'd0)));
  assume property (@(posedge clk)
      !(rst_n && prev_rst_n) || ((commit_pending | (prev_commit_pending & ~prev_commit_take)) == commit_pending));

  a_fifo_bound :
  assert property (@(posedge clk) !rst_n || fifo_ok);
  a_out_track :
  assert property (@(posedge clk) !(rst_n && handshake) || out_track_ok);
  a_out_zero :
  assert property (@(posedge clk) !(rst_n && m_axis_llr_tvalid) || out_form_ok);
  a_out_hold :
  assert property (@(posedge clk)
      !(rst_n && prev_rst_n && prev_stall) || (m_axis_llr_tvalid && m_axis_llr_tdata == prev_tdata &&
      m_axis_llr_tuser == prev_tuser && m_axis_llr_tlast == prev_tlast));
  a_credit_bound :
  assert property (@(posedge clk) !rst_n || credit_count <= CREDITS);
  a_credit_take :
  assert property (@(posedge clk) !(rst_n && take) || credit_count >= 8'd2);
  a_credit_exact :
  assert property (@(posedge clk) !rst_n || credit_count == credit_expect);
  a_credit_drained :
  assert property (@(posedge clk)
      !(rst_n && prev_rst_n && quiet && prev_quiet) || pack_owed == 8'd0);
`else
  m_beat_range :
  assume property (@(posedge clk) disable iff (!rst_n) s_axis_re_tvalid |-> beat_in_range);
  m_update_done :
  assume property (@(posedge clk) disable iff (!rst_n)
      (!update_done[0] || requests[2:0] != 3'd0) && (!update_done[1] || requests[5:3] != 3'd0));
  m_commit_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      prev_rst_n |-> (commit_pending | (prev_commit_pending & ~prev_commit_take)) == commit_pending);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_ok);
  a_out_track :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> out_track_ok);
  a_out_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> out_form_ok);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ));
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_count <= CREDITS);
  a_credit_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> credit_count >= 8'd2);
  a_credit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) credit_count == credit_expect);
  a_credit_drained :
  assert property (@(posedge clk) disable iff (!rst_n) quiet && prev_quiet |-> pack_owed == 8'd0);
`endif

endmodule
