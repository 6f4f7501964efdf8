// Random runs through the core harness for the concurrent properties
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_core_props;

  localparam CYCLES = 40000;

  reg                        clk = 1'b0;
  reg                        rst_n = 1'b0;
  reg                        cb_offer = 1'b0;
  reg                        bg_pick = 1'b0;
  reg  [                1:0] zc_pick = 2'd0;
  reg  [                1:0] rows_pick = 2'd0;
  reg                        iter_pick = 1'b0;
  reg                        et_pick = 1'b0;
  reg  [`KPD_LDPC_LOAD_W-1:0] ld_data = '0;
  reg                        hd_rd_pick = 1'b0;
  reg                        hd_release_pick = 1'b0;
  reg  [                6:0] track_col_pick = 7'd0;
  integer                    cycle;
  integer                    cbs = 0;
  integer                    tracked_reads = 0;

  kpd_ldpc_core_props u_props (
      .clk            (clk),
      .rst_n          (rst_n),
      .cb_offer       (cb_offer),
      .bg_pick        (bg_pick),
      .zc_pick        (zc_pick),
      .rows_pick      (rows_pick),
      .iter_pick      (iter_pick),
      .et_pick        (et_pick),
      .ld_data        (ld_data),
      .hd_rd_pick     (hd_rd_pick),
      .hd_release_pick(hd_release_pick),
      .track_col_pick (track_col_pick)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n && u_props.accept) cbs <= cbs + 1;
    if (rst_n && u_props.read_s1) tracked_reads <= tracked_reads + 1;
  end

  // The tracked column changes only in reset, one of the first 32 columns.
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle % 4000 == 3990) begin
        rst_n <= 1'b0;
        track_col_pick <= $urandom % 32;
      end else begin
        rst_n <= cycle >= 3;
      end
      cb_offer <= ($urandom % 4) == 0;
      bg_pick <= $urandom;
      zc_pick <= $urandom;
      rows_pick <= $urandom;
      iter_pick <= $urandom;
      et_pick <= $urandom;
      ld_data <= {128{$urandom}};
      hd_rd_pick <= $urandom;
      hd_release_pick <= ($urandom % 8) == 0;
    end
    $display("tb_kpd_ldpc_core_props: %0d cycles, %0d CBs, %0d reads of the tracked column",
             CYCLES, cbs, tracked_reads);
    if (cbs < 20 || tracked_reads < 100) $error("too few CBs or tracked reads");
    $finish;
  end

endmodule
