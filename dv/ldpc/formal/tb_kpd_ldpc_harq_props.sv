// Random runs through the harq harness for the concurrent properties
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_harq_props;

  localparam CYCLES = 30000;

  reg       clk = 1'b0;
  reg       rst_n = 1'b0;
  reg       cmd_offer = 1'b0;
  reg       cmd_two_pick = 1'b0;
  reg [4:0] cmd_read_pick = 5'd0;
  reg [4:0] cmd_write_pick = 5'd0;
  reg [3:0] cmd_base_pick = 4'd0;
  reg       hq_rd_ready = 1'b0;
  reg       hq_wr_valid = 1'b0;
  reg       hq_done_ready = 1'b0;
  reg       m_axi_awready = 1'b0;
  reg       m_axi_wready = 1'b0;
  reg       m_axi_bvalid = 1'b0;
  reg [1:0] m_axi_bresp = 2'd0;
  reg       m_axi_arready = 1'b0;
  reg       m_axi_rvalid = 1'b0;
  reg [1:0] m_axi_rresp = 2'd0;
  reg       m_axi_rlast = 1'b0;
  reg       track_pick = 1'b0;
  integer   cycle;
  integer   reads = 0;
  integer   writes = 0;
  integer   dones = 0;

  kpd_ldpc_harq_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_offer     (cmd_offer),
      .cmd_two_pick  (cmd_two_pick),
      .cmd_read_pick (cmd_read_pick),
      .cmd_write_pick(cmd_write_pick),
      .cmd_base_pick (cmd_base_pick),
      .hq_rd_ready   (hq_rd_ready),
      .hq_wr_valid   (hq_wr_valid),
      .hq_done_ready (hq_done_ready),
      .m_axi_awready (m_axi_awready),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arready (m_axi_arready),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .track_pick    (track_pick)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n && u_props.ar_take) reads <= reads + 1;
    if (rst_n && u_props.aw_take) writes <= writes + 1;
    if (rst_n && u_props.hq_done_valid && hq_done_ready) dones <= dones + 1;
  end

  // Phases of slow and fast memory and rx, so that the read buffer and the
  // outstanding limits fill now and then.
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle % 7500 == 7490) rst_n <= 1'b0;
      else rst_n <= cycle >= 3;
      cmd_offer <= ($urandom % 4) == 0;
      cmd_two_pick <= $urandom;
      cmd_read_pick <= $urandom;
      cmd_write_pick <= $urandom;
      cmd_base_pick <= $urandom;
      hq_rd_ready <= ($urandom % 8) < (((cycle / 1000) % 2) ? 1 : 7);
      hq_wr_valid <= ($urandom % 4) != 0;
      hq_done_ready <= ($urandom % 2) == 0;
      m_axi_awready <= ($urandom % 3) != 0;
      m_axi_wready <= ($urandom % 4) != 0;
      m_axi_bvalid <= ($urandom % 8) < (((cycle / 700) % 2) ? 1 : 5);
      m_axi_bresp <= (($urandom % 16) == 0) ? 2'd2 : 2'd0;
      m_axi_arready <= ($urandom % 3) != 0;
      m_axi_rvalid <= ($urandom % 4) != 0;
      m_axi_rresp <= (($urandom % 32) == 0) ? 2'd2 : 2'd0;
      m_axi_rlast <= $urandom;
      track_pick <= ($urandom % 4) == 0;
    end
    $display("tb_kpd_ldpc_harq_props: %0d cycles, %0d read bursts, %0d write bursts, %0d jobs done",
             CYCLES, reads, writes, dones);
    if (reads < 200 || writes < 200 || dones < 50) $error("too little traffic");
    $finish;
  end

endmodule
