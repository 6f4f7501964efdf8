// Random runs through the out harness for the concurrent properties
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_out_props;

  localparam CYCLES = 30000;
  localparam SEQ_W = `KPD_LDPC_SEQ_W;

  reg                          clk = 1'b0;
  reg                          rst_n = 1'b0;
  reg                          cmd_offer = 1'b0;
  reg  [                  1:0] cmd_kind_pick = 2'd0;
  reg  [  `KPD_LDPC_TAG_W-1:0] cmd_tag_pick = '0;
  reg  [                  4:0] cmd_bytes_pick = 5'd0;
  reg                          cmd_two_pick = 1'b0;
  reg                          cmd_crc24_pick = 1'b0;
  reg  [                  1:0] hd_valid = 2'b00;
  reg  [          2*SEQ_W-1:0] hd_seq = '0;
  reg  [2*`KPD_LDPC_ITER_W-1:0] hd_iters = '0;
  reg  [ 2*`KPD_LDPC_HD_W-1:0] hd_rd_data = '0;
  reg                          rx_done_valid = 1'b0;
  reg                          rx_done_short = 1'b0;
  reg                          rx_done_long = 1'b0;
  reg                          hq_done_valid = 1'b0;
  reg                          hq_done_read_error = 1'b0;
  reg                          hq_done_write_error = 1'b0;
  reg                          m_axis_tb_tready = 1'b0;
  reg                          m_axis_sts_tready = 1'b0;
  reg                          track_pick = 1'b0;
  reg  [            SEQ_W-1:0] seq_next = '0;
  integer                      cycle;
  integer                      statuses = 0;
  integer                      lasts = 0;

  kpd_ldpc_out_props u_props (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_offer          (cmd_offer),
      .cmd_kind_pick      (cmd_kind_pick),
      .cmd_tag_pick       (cmd_tag_pick),
      .cmd_bytes_pick     (cmd_bytes_pick),
      .cmd_two_pick       (cmd_two_pick),
      .cmd_crc24_pick     (cmd_crc24_pick),
      .hd_valid           (hd_valid),
      .hd_seq             (hd_seq),
      .hd_iters           (hd_iters),
      .hd_rd_data         (hd_rd_data),
      .rx_done_valid      (rx_done_valid),
      .rx_done_short      (rx_done_short),
      .rx_done_long       (rx_done_long),
      .hq_done_valid      (hq_done_valid),
      .hq_done_read_error (hq_done_read_error),
      .hq_done_write_error(hq_done_write_error),
      .m_axis_tb_tready   (m_axis_tb_tready),
      .m_axis_sts_tready  (m_axis_sts_tready),
      .track_pick         (track_pick)
  );

  always #5 clk = ~clk;

  // a release is taken at the clock edge, and the core lets go after it
  reg [1:0] released = 2'b00;
  always @(posedge clk) released <= u_props.hd_release;

  always @(posedge clk) begin
    if (u_props.m_axis_sts_tvalid && m_axis_sts_tready) statuses <= statuses + 1;
    if (u_props.m_axis_tb_tvalid && m_axis_tb_tready && u_props.m_axis_tb_tlast) lasts <= lasts + 1;
  end

  // Two cores take CBs in sequence order and hold each until out releases it.
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle % 5000 == 4990) rst_n <= 1'b0;
      else rst_n <= cycle >= 3;
      if (!rst_n) begin
        hd_valid <= 2'b00;
        seq_next <= '0;
      end else begin
        if (released[0]) hd_valid[0] <= 1'b0;
        if (released[1]) hd_valid[1] <= 1'b0;
        if (!hd_valid[0] && ($urandom % 4) == 0) begin
          hd_valid[0] <= 1'b1;
          hd_seq[SEQ_W-1:0] <= seq_next;
          hd_iters[`KPD_LDPC_ITER_W-1:0] <= 1 + $urandom % 8;
          seq_next <= seq_next + 1'b1;
        end else if (!hd_valid[1] && ($urandom % 4) == 0) begin
          hd_valid[1] <= 1'b1;
          hd_seq[2*SEQ_W-1:SEQ_W] <= seq_next;
          hd_iters[2*`KPD_LDPC_ITER_W-1:`KPD_LDPC_ITER_W] <= 1 + $urandom % 8;
          seq_next <= seq_next + 1'b1;
        end
      end
      cmd_offer <= ($urandom % 3) == 0;
      cmd_kind_pick <= $urandom;
      cmd_tag_pick <= $urandom;
      cmd_bytes_pick <= $urandom;
      cmd_two_pick <= $urandom;
      cmd_crc24_pick <= $urandom;
      hd_rd_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      rx_done_valid <= ($urandom % 3) == 0;
      rx_done_short <= $urandom;
      rx_done_long <= $urandom;
      hq_done_valid <= ($urandom % 3) == 0;
      hq_done_read_error <= $urandom;
      hq_done_write_error <= $urandom;
      m_axis_tb_tready <= ($urandom % 4) != 0;
      m_axis_sts_tready <= ($urandom % 3) != 0;
      track_pick <= ($urandom % 4) == 0;
    end
    $display("tb_kpd_ldpc_out_props: %0d cycles, %0d statuses, %0d TBs", CYCLES, statuses, lasts);
    if (statuses < 100 || lasts < 50) $error("too few statuses or TBs");
    $finish;
  end

endmodule
