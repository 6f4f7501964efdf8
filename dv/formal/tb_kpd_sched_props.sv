// Random planner, progress, CRC queue and verdict traffic through the scheduler harness
`include "kpd_defs.vh"

module tb_kpd_sched_props;

  localparam CYCLES = 30000;

  reg                  clk = 1'b0;
  reg                  rst_n = 1'b0;
  reg                  desc_wr_en = 1'b0;
  reg                  snap_wr_en = 1'b0;
  reg                  s_commit_valid = 1'b0;
  reg                  commit_pick = 1'b0;
  reg  [          1:0] commit_c = 2'd0;
  reg  [          1:0] commit_s = 2'd0;
  reg                  prog_valid = 1'b0;
  reg                  prog_pick = 1'b0;
  reg                  prog_bound = 1'b0;
  reg  [`KPD_BUF_W-1:0] prog_buf = '0;
  reg  [`KPD_SYM_W-1:0] prog_sym = '0;
  reg                  prog_closed = 1'b0;
  reg                  m_job_ready = 1'b0;
  reg                  crcq_full = 1'b0;
  reg                  verdict_valid = 1'b0;
  reg                  verdict_pick = 1'b0;
  reg                  fired = 1'b0;
  integer              cycle;
  integer              jobs = 0;
  integer              releases = 0;

  kpd_sched_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc_wr_en    (desc_wr_en),
      .snap_wr_en    (snap_wr_en),
      .s_commit_valid(s_commit_valid),
      .commit_pick   (commit_pick),
      .commit_c      (commit_c),
      .commit_s      (commit_s),
      .prog_valid    (prog_valid),
      .prog_pick     (prog_pick),
      .prog_bound    (prog_bound),
      .prog_buf      (prog_buf),
      .prog_sym      (prog_sym),
      .prog_closed   (prog_closed),
      .m_job_ready   (m_job_ready),
      .crcq_full     (crcq_full),
      .verdict_valid (verdict_valid),
      .verdict_pick  (verdict_pick)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    fired <= u_props.job_fire;
    if (rst_n && u_props.job_fire) jobs = jobs + 1;
    if (rst_n && u_props.ctx_release_valid) releases = releases + 1;
  end

  // every request obeys the harness assumptions for the state after this edge
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      rst_n <= (cycle >= 3) && (($urandom % 5000) != 0);
      desc_wr_en <= ($urandom % 4) == 0;
      snap_wr_en <= ($urandom % 4) == 0;

      commit_pick = $urandom;
      s_commit_valid <= (($urandom % 8) == 0) && !u_props.live[commit_pick];
      commit_c <= $urandom;
      commit_s <= $urandom;

      prog_pick = $urandom;
      prog_valid <= (($urandom % 4) == 0) && !u_props.closed_seen[prog_pick] &&
          !(u_props.live[prog_pick] && u_props.zero[prog_pick]);
      prog_bound <= $urandom;
      prog_buf <= $urandom;
      prog_sym <= $urandom;
      prog_closed <= ($urandom % 6) == 0;

      verdict_pick = $urandom;
      verdict_valid <= (($urandom % 3) == 0) &&
          (u_props.issued[verdict_pick] != u_props.verdicts[verdict_pick]);

      m_job_ready <= $urandom;
      if (crcq_full) crcq_full <= ($urandom % 4) != 0;
      else crcq_full <= fired && (($urandom % 2) == 0);
    end
    $display("tb_kpd_sched_props: %0d cycles, %0d jobs, %0d releases", CYCLES, jobs, releases);
    $finish;
  end

endmodule
