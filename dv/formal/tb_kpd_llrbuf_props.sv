// Random windows, beats, cancels, releases and retirements through the LLR buffer harness
`include "kpd_defs.vh"

module tb_kpd_llrbuf_props;

  localparam CYCLES = 30000;

  reg       clk = 1'b0;
  reg       rst_n = 1'b0;
  reg       s_axis_llr_tvalid = 1'b0;
  reg       s_axis_llr_tlast = 1'b0;
  reg       beat_cell = 1'b0;
  reg       beat_slot = 1'b0;
  reg [1:0] beat_sym = 2'd0;
  reg       beat_prb = 1'b0;
  reg [3:0] beat_re = 4'd0;
  reg [3:0] beat_nre = 4'd8;
  reg       s_win_valid = 1'b0;
  reg       win_cell = 1'b0;
  reg [1:0] win_ctx = 2'd0;
  reg       win_slot = 1'b0;
  reg [1:0] win_first = 2'd0;
  reg [1:0] win_last = 2'd0;
  reg       cancel_valid = 1'b0;
  reg       cancel_cell = 1'b0;
  reg [1:0] cancel_ctx = 2'd0;
  reg [1:0] hold = 2'd0;
  reg       rel_valid = 1'b0;
  reg [1:0] rel_buf = 2'd0;
  reg       retire_valid = 1'b0;
  reg [2:0] retire_pick = 3'd0;
  reg [2:0] pick;
  reg [1:0] span;
  reg [1:0] first;
  reg       taken = 1'b0;
  reg       retire_now;
  integer   cycle;
  integer   binds = 0;
  integer   writes = 0;
  integer   frees = 0;

  kpd_llrbuf_props u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .beat_cell        (beat_cell),
      .beat_slot        (beat_slot),
      .beat_sym         (beat_sym),
      .beat_prb         (beat_prb),
      .beat_re          (beat_re),
      .beat_nre         (beat_nre),
      .s_win_valid      (s_win_valid),
      .win_cell         (win_cell),
      .win_ctx          (win_ctx),
      .win_slot         (win_slot),
      .win_first        (win_first),
      .win_last         (win_last),
      .cancel_valid     (cancel_valid),
      .cancel_cell      (cancel_cell),
      .cancel_ctx       (cancel_ctx),
      .hold             (hold),
      .rel_valid        (rel_valid),
      .rel_buf          (rel_buf),
      .retire_valid     (retire_valid),
      .retire_pick      (retire_pick)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    taken <= s_axis_llr_tvalid & u_props.s_axis_llr_tready;
    if (rst_n && u_props.binding) binds = binds + 1;
    if (rst_n) frees = frees + $countones(u_props.freeing);
    if (rst_n && u_props.row_write) writes = writes + 1;
  end

  // every request obeys the harness assumptions for the state after this edge
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      rst_n <= (cycle >= 3) && (($urandom % 5000) != 0);

      // a REG is eight REs and then one, a few beats are malformed
      if (taken && beat_re == 4'd0 && beat_nre == 4'd8 && ($urandom % 4) != 0) begin
        s_axis_llr_tlast <= ($urandom % 3) == 0;
        beat_re <= 4'd8;
        beat_nre <= 4'd1;
      end else if (!s_axis_llr_tvalid || taken || ($urandom % 8) == 0) begin
        s_axis_llr_tvalid <= ($urandom % 2) == 0;
        s_axis_llr_tlast <= 1'b0;
        beat_cell <= $urandom;
        beat_slot <= $urandom;
        beat_sym <= $urandom;
        beat_prb <= $urandom;
        beat_re <= (($urandom % 8) == 0) ? $urandom : 4'd0;
        beat_nre <= (($urandom % 8) == 0) ? $urandom : 4'd8;
      end

      pick = $urandom;
      span = $urandom % 3;
      s_win_valid <= (($urandom % 4) == 0) && !u_props.live[pick];
      win_cell <= pick[2];
      win_ctx <= pick[1:0];
      win_slot <= $urandom;
      first = $urandom % (4 - span);
      win_first <= first;
      win_last <= first + span;

      retire_pick = $urandom;
      retire_now = (($urandom % 4) == 0) && u_props.live[retire_pick] &&
          ((u_props.ctx_closed[retire_pick] && !u_props.ctx_holds[retire_pick]) ||
           u_props.ctx_cancelled[retire_pick]) && retire_pick != pick;
      retire_valid <= retire_now;

      pick = $urandom;
      cancel_valid <= (($urandom % 12) == 0) && u_props.live[pick] &&
          !u_props.ctx_cancelled[pick] && !u_props.ctx_released[pick] &&
          !(retire_now && retire_pick == pick);
      cancel_cell <= pick[2];
      cancel_ctx <= pick[1:0];

      rel_buf = $urandom;
      rel_valid <= (($urandom % 4) == 0) && u_props.reported[rel_buf] &&
          !u_props.released_seen[rel_buf] && !u_props.ctx_cancelled[u_props.owner[rel_buf]];

      hold <= (($urandom % 8) == 0) ? $urandom : 2'd0;
    end
    $display("tb_kpd_llrbuf_props: %0d cycles, %0d bindings, %0d row writes, %0d frees", CYCLES,
             binds, writes, frees);
    $finish;
  end

endmodule
