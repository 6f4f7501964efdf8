// Random decodes through the CRC check harness for the concurrent properties
`include "kpd_defs.vh"

module tb_kpd_crc_props;

  localparam CYCLES = 30000;

  reg                         clk = 1'b0;
  reg                         rst_n = 1'b0;
  reg                         crcq_push = 1'b0;
  reg  [     `KPD_DESC_W-1:0] crcq_desc = '0;
  reg  [     `KPD_CELL_W-1:0] crcq_cell = '0;
  reg  [      `KPD_CTX_W-1:0] crcq_ctx = '0;
  reg  [      `KPD_SEQ_W-1:0] crcq_seq = '0;
  reg                         snap_wr_en = 1'b0;
  reg  [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr = '0;
  reg  [                31:0] snap_wr_data = '0;
  reg                         s_valid = 1'b0;
  reg  [       `KPD_KMAX-1:0] s_bits = '0;
  reg  [       `KPD_PM_W-1:0] s_pm = '0;
  reg                         s_last = 1'b0;
  reg  [      `KPD_SEQ_W-1:0] s_seq = '0;
  reg  [        `KPD_K_W-1:0] s_k = '0;
  reg                         m_axis_dci_tready = 1'b0;
  reg                         track_pick = 1'b0;
  reg  [                 2:0] path_index = 3'd0;
  reg  [                 5:0] word;
  integer                     cycle;
  integer                     results = 0;
  integer                     verdicts = 0;

  kpd_crc_props u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .crcq_push        (crcq_push),
      .crcq_desc        (crcq_desc),
      .crcq_cell        (crcq_cell),
      .crcq_ctx         (crcq_ctx),
      .crcq_seq         (crcq_seq),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_valid          (s_valid),
      .s_bits           (s_bits),
      .s_pm             (s_pm),
      .s_last           (s_last),
      .s_seq            (s_seq),
      .s_k              (s_k),
      .m_axis_dci_tready(m_axis_dci_tready),
      .track_pick       (track_pick)
  );

  always #5 clk = ~clk;

  // snapshot words of cells 0 and 1, contexts 0 and 1; RNTI values 0 to 5
  // so that the path stand-in matches often, entries 4 to 15 invalid
  // The first 256 cycles, in reset, write every word of those contexts once,
  // so that no read returns an unknown value.
  reg [8:0] sweep = 9'd0;
  always @(posedge clk) begin
    if (!sweep[8]) begin
      snap_wr_en <= 1'b1;
      snap_wr_addr <= {1'b0, sweep[7], 2'b00, sweep[6], 6'd0};
      word = sweep[5:0];
      sweep <= sweep + 9'd1;
    end else begin
      snap_wr_en <= ($urandom % 8) == 0;
      snap_wr_addr <= {1'b0, 1'($urandom), 2'b00, 1'($urandom), 6'd0};
      word = $urandom % 48;
    end
    snap_wr_addr[5:0] <= word;
    if (word >= `KPD_SW_RNTI)
      snap_wr_data <= {(word < `KPD_SW_RNTI + 4) && ($urandom % 3 != 0), 12'd0, 3'($urandom),
                       16'($urandom % 6)};
    else if (word >= `KPD_SW_SIZE && word < `KPD_SW_SIZE + 4)
      snap_wr_data <= {8'd0, ($urandom % 3 == 0) ? 8'($urandom) : 8'hff, 8'd0,
                       8'(12 + $urandom % 28)};
    else
      snap_wr_data <= $urandom;
  end

  // scheduler side: descriptors with K of 60, all sizes and random masks
  always @(posedge clk) begin
    crcq_push <= 1'b0;
    if (rst_n && !u_props.crcq_full && !crcq_push && ($urandom % 4) == 0) begin
      crcq_push <= 1'b1;
      crcq_desc <= {$urandom, $urandom};
      crcq_desc[`KPD_D_K] <= 8'd60;
      crcq_desc[`KPD_D_SIZE_MASK] <= 4'($urandom) | 4'd1;
      crcq_cell <= 2'($urandom % 2);
      crcq_ctx <= 3'($urandom % 2);
    end
  end

  // decoder side: eight paths a decode, held while stalled
  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
      path_index <= 3'd0;
    end else if (!s_valid || u_props.s_ready) begin
      if (s_valid) path_index <= path_index + 3'd1;
      s_valid <= ($urandom % 4) != 0;
      s_last <= s_valid ? (path_index == 3'd6) : (path_index == 3'd7);
      s_pm <= $urandom;
      s_bits <= {6{$urandom}};
    end
  end

  always @(posedge clk) begin
    // the port stalls for long stretches so the result queue fills
    m_axis_dci_tready <= cycle[12] ? (($urandom % 64) == 0) : (($urandom % 4) == 0);
    track_pick <= ($urandom % 4) == 0;
    if (rst_n && u_props.result_push) results = results + 1;
    if (rst_n && u_props.verdict_valid) verdicts = verdicts + 1;
  end

  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      rst_n <= (cycle >= 260) && (($urandom % 10000) != 0);
    end
    $display("tb_kpd_crc_props: %0d cycles, %0d verdicts, %0d results", CYCLES, verdicts,
             results);
    $finish;
  end

endmodule
