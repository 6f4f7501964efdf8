// Random runs through the rx harness for the concurrent properties
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_rx_props;

  localparam CYCLES = 30000;

  reg                        clk = 1'b0;
  reg                        rst_n = 1'b0;
  reg                        cmd_offer = 1'b0;
  reg                        cmd_drop_pick = 1'b0;
  reg                        cmd_two_pick = 1'b0;
  reg  [                1:0] cmd_tag_pick = 2'd0;
  reg  [                5:0] cmd_e_pick = 6'd0;
  reg  [                1:0] cmd_qm_pick = 2'd0;
  reg                        cmd_comb_pick = 1'b0;
  reg  [                1:0] cmd_old_pick = 2'd0;
  reg                        cmd_write_back_pick = 1'b0;
  reg                        s_axis_llr_tvalid = 1'b0;
  reg  [                1:0] s_axis_llr_tag = 2'd0;
  reg                        s_axis_llr_tlast = 1'b0;
  reg                        hq_rd_valid = 1'b0;
  reg                        hq_wr_ready = 1'b0;
  reg                        rx_done_ready = 1'b0;
  reg  [                1:0] core_ready_pick = 2'd0;
  reg  [                1:0] core_load_pick = 2'd0;
  reg  [                1:0] core_done_pick = 2'd0;
  reg  [                1:0] core_idle_pick = 2'd0;
  reg  [`KPD_LDPC_WORD_W-1:0] core_word_pick = '0;
  integer                    cycle;
  integer                    fills = 0;
  integer                    hand_offs = 0;

  kpd_ldpc_rx_props u_props (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_offer          (cmd_offer),
      .cmd_drop_pick      (cmd_drop_pick),
      .cmd_two_pick       (cmd_two_pick),
      .cmd_tag_pick       (cmd_tag_pick),
      .cmd_e_pick         (cmd_e_pick),
      .cmd_qm_pick        (cmd_qm_pick),
      .cmd_comb_pick      (cmd_comb_pick),
      .cmd_old_pick       (cmd_old_pick),
      .cmd_write_back_pick(cmd_write_back_pick),
      .s_axis_llr_tvalid  (s_axis_llr_tvalid),
      .s_axis_llr_tag     (s_axis_llr_tag),
      .s_axis_llr_tlast   (s_axis_llr_tlast),
      .hq_rd_valid        (hq_rd_valid),
      .hq_wr_ready        (hq_wr_ready),
      .rx_done_ready      (rx_done_ready),
      .core_ready_pick    (core_ready_pick),
      .core_load_pick     (core_load_pick),
      .core_done_pick     (core_done_pick),
      .core_idle_pick     (core_idle_pick),
      .core_word_pick     (core_word_pick)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n && (u_props.clear_0 || u_props.clear_1)) fills <= fills + 1;
    if (rst_n && u_props.hand_off) hand_offs <= hand_offs + 1;
  end

  // Beats carry the tag of the command on offer most of the time. A beat is
  // held until rx takes it.
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle % 7500 == 7490) rst_n <= 1'b0;
      else rst_n <= cycle >= 3;
      if (!s_axis_llr_tvalid || u_props.s_axis_llr_tready) begin
        s_axis_llr_tvalid <= ($urandom % 4) != 0;
        s_axis_llr_tag <= (($urandom % 8) != 0) ? u_props.u_rx.bound_tag_reg[1:0] : $urandom;
        s_axis_llr_tlast <= ($urandom % 6) == 0;
      end
      cmd_offer <= ($urandom % 3) == 0;
      cmd_drop_pick <= ($urandom % 6) == 0;
      cmd_two_pick <= $urandom;
      cmd_tag_pick <= $urandom;
      cmd_e_pick <= $urandom;
      cmd_qm_pick <= $urandom;
      cmd_comb_pick <= $urandom;
      cmd_old_pick <= $urandom;
      cmd_write_back_pick <= $urandom;
      hq_rd_valid <= ($urandom % 3) != 0;
      hq_wr_ready <= ($urandom % 3) != 0;
      rx_done_ready <= ($urandom % 2) == 0;
      core_ready_pick <= $urandom;
      core_load_pick <= $urandom;
      core_done_pick <= (($urandom % 4) == 0) ? 2'b11 : 2'b00;
      core_idle_pick <= (($urandom % 8) == 0) ? 2'b11 : 2'b00;
      core_word_pick <= $urandom % 32;
    end
    $display("tb_kpd_ldpc_rx_props: %0d cycles, %0d fills, %0d hand-offs", CYCLES, fills, hand_offs);
    if (fills < 200 || hand_offs < 200) $error("too few fills or hand-offs");
    $finish;
  end

endmodule
