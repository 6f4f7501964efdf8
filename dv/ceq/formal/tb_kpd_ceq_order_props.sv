// Random runs through the order harness for the concurrent properties
`include "kpd_ceq_defs.vh"

module tb_kpd_ceq_order_props;

  localparam CYCLES = 30000;

  reg                               clk = 1'b0;
  reg                               rst_n = 1'b0;
  reg                               s_axis_re_tvalid = 1'b0;
  reg     [`KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata = '0;
  reg     [`KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser = '0;
  reg                               s_axis_re_tlast = 1'b0;
  reg                               ctrl_enable_pick = 1'b0;
  reg     [                    1:0] cell_enable_pick = 2'd0;
  reg     [                    3:0] antennas_pick = 4'd0;
  reg     [                    3:0] desc_valid_pick = 4'd0;
  reg     [                    3:0] desc_ref_pick = 4'd0;
  reg     [                    3:0] desc_gran_pick = 4'd0;
  reg     [                    7:0] desc_width_pick = 8'd0;
  reg     [                    7:0] desc_dur_pick = 8'd0;
  reg     [                    7:0] desc_bundle_pick = 8'd0;
  reg     [                   63:0] desc_nid_pick = 64'd0;
  reg     [                   47:0] desc_bwp_pick = 48'd0;
  reg     [                   15:0] desc_first_pick = 16'd0;
  reg     [                    7:0] desc_bitmap_pick = 8'd0;
  reg     [                    1:0] commit_pending = 2'd0;
  reg     [                    1:0] update_done = 2'd0;
  reg                               m_axis_llr_tready = 1'b0;
  reg                               track_pick = 1'b0;
  integer                           cycle;
  integer                           tokens = 0;
  integer                           markers = 0;
  integer                           beats = 0;
  integer                           out_beats = 0;

  kpd_ceq_order_props u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_re_tvalid (s_axis_re_tvalid),
      .s_axis_re_tdata  (s_axis_re_tdata),
      .s_axis_re_tuser  (s_axis_re_tuser),
      .s_axis_re_tlast  (s_axis_re_tlast),
      .ctrl_enable_pick (ctrl_enable_pick),
      .cell_enable_pick (cell_enable_pick),
      .antennas_pick    (antennas_pick),
      .desc_valid_pick  (desc_valid_pick),
      .desc_ref_pick    (desc_ref_pick),
      .desc_gran_pick   (desc_gran_pick),
      .desc_width_pick  (desc_width_pick),
      .desc_dur_pick    (desc_dur_pick),
      .desc_bundle_pick (desc_bundle_pick),
      .desc_nid_pick    (desc_nid_pick),
      .desc_bwp_pick    (desc_bwp_pick),
      .desc_first_pick  (desc_first_pick),
      .desc_bitmap_pick (desc_bitmap_pick),
      .commit_pending   (commit_pending),
      .update_done      (update_done),
      .m_axis_llr_tready(m_axis_llr_tready),
      .track_pick       (track_pick)
  );

  always #5 clk = ~clk;

  // settings: new values in every reset, mostly enabled
  always @(posedge clk) begin
    ctrl_enable_pick <= ($urandom % 8) != 0;
    cell_enable_pick <= {($urandom % 6) != 0, ($urandom % 6) != 0};
    antennas_pick <= $urandom;
    desc_valid_pick <= {
      ($urandom % 5) != 0, ($urandom % 5) != 0, ($urandom % 5) != 0, ($urandom % 5) != 0
    };
    desc_ref_pick <= $urandom;
    desc_gran_pick <= $urandom;
    desc_width_pick <= $urandom;
    desc_dur_pick <= $urandom;
    desc_bundle_pick <= $urandom;
    desc_nid_pick <= {$urandom, $urandom};
    desc_bwp_pick <= {$urandom, $urandom};
    desc_first_pick <= {4'($urandom % 3), 4'($urandom % 3), 4'($urandom % 3), 4'($urandom % 3)};
    desc_bitmap_pick <= ($urandom % 4) == 0 ? 8'($urandom) : 8'hff;
  end

  // runs of whole PRBs in ascending order, with framing errors now and then
  reg       run_active = 1'b0;
  reg [3:0] key = 4'd0;
  reg [2:0] prb = 3'd0;
  reg [1:0] group = 2'd0;
  reg       last;
  reg [1:0] beat_group;
  reg [2:0] beat_prb;
  reg       beat_end;
  reg       beat_tlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axis_re_tvalid <= 1'b0;
      run_active <= 1'b0;
    end else if (!s_axis_re_tvalid || u_props.s_axis_re_tready) begin
      if (($urandom % 4) == 0) begin
        s_axis_re_tvalid <= 1'b0;
      end else begin
        if (!run_active) begin
          key = $urandom;
          prb = $urandom % 5;
          group = 2'd0;
          run_active = 1'b1;
        end
        last = (group == 2'd2) && (prb >= 3'd6 || ($urandom % 3) == 0);
        beat_group = (($urandom % 40) == 0) ? 2'($urandom) : group;
        beat_prb = (($urandom % 40) == 0) ? 3'($urandom) : prb;
        beat_end = last || (($urandom % 60) == 0);
        beat_tlast = beat_end && (($urandom % 2) == 0);
        if (($urandom % 50) == 0) key = $urandom;
        s_axis_re_tvalid <= 1'b1;
        s_axis_re_tdata <= {$urandom, $urandom, 448'd0, $urandom};
        s_axis_re_tuser <= {
          beat_end,
          beat_group,
          6'd0,
          beat_prb,
          3'd0,
          key[3],
          3'd0,
          key[2],
          6'd0,
          key[1],
          1'b0,
          key[0]
        };
        s_axis_re_tlast <= beat_tlast;
        if (beat_end) begin
          run_active = 1'b0;
        end else if (group == 2'd2) begin
          group = 2'd0;
          prb   = prb + 3'd1 + 3'($urandom % 2);
          if (prb < 3'd2) run_active = 1'b0;
        end else begin
          group = group + 2'd1;
        end
      end
    end
  end

  // tracker answers and COMMIT requests within the rules, output stalls
  reg [2:0] next_requests;
  integer cell_index;

  always @(posedge clk) begin
    for (cell_index = 0; cell_index < 2; cell_index = cell_index + 1) begin
      next_requests = u_props.requests[3*cell_index+:3] + u_props.close_token[cell_index] +
          u_props.commit_take[cell_index] - update_done[cell_index];
      update_done[cell_index] <= rst_n && next_requests != 3'd0 && ($urandom % 12) == 0;
      if (u_props.commit_take[cell_index]) commit_pending[cell_index] <= 1'b0;
      else if (($urandom % 400) == 0) commit_pending[cell_index] <= 1'b1;
    end
    // long stretches of backpressure fill the FIFO to its credit limit
    m_axis_llr_tready <= (cycle % 3000 < 1200) ? (($urandom % 16) == 0) : (($urandom % 4) != 0);
    track_pick <= ($urandom % 3) == 0;
    if (rst_n && u_props.grp_valid) tokens = tokens + 1;
    if (rst_n && u_props.grp_valid && u_props.grp_marker) markers = markers + 1;
    if (rst_n && u_props.take) beats = beats + 1;
    if (rst_n && u_props.handshake) out_beats = out_beats + 1;
  end

  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      rst_n <= (cycle >= 4) && (($urandom % 6000) != 0);
    end
    $display(
        "tb_kpd_ceq_order_props: %0d cycles, %0d beats, %0d tokens, %0d markers, %0d LLR beats",
        CYCLES, beats, tokens, markers, out_beats);
    $finish;
  end

endmodule
