// Random runs through the job harness for the concurrent properties
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_job_props;

  localparam CYCLES = 30000;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam JOBS = `KPD_LDPC_JOBS;

  reg                  clk = 1'b0;
  reg                  rst_n = 1'b0;
  reg                  job_valid = 1'b0;
  reg  [    TAG_W-1:0] job_tag_pick = '0;
  reg  [     JOBS-1:0] queue_valid = '0;
  reg  [JOBS*TAG_W-1:0] queue_tags = '0;
  reg                  pkt_valid = 1'b0;
  reg  [    TAG_W-1:0] pkt_tag = '0;
  reg                  rx_end_pick = 1'b0;
  reg                  rxc_ready = 1'b0;
  reg                  hqc_ready = 1'b0;
  reg                  outc_ready = 1'b0;
  reg                  rx_taken = 1'b0;
  integer              cycle;
  integer              entry;
  integer              jobs = 0;
  integer              missing = 0;

  kpd_ldpc_job_props u_props (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_tag_pick(job_tag_pick),
      .queue_valid (queue_valid),
      .queue_tags  (queue_tags),
      .pkt_valid   (pkt_valid),
      .pkt_tag     (pkt_tag),
      .rx_end_pick (rx_end_pick),
      .rxc_ready   (rxc_ready),
      .hqc_ready   (hqc_ready),
      .outc_ready  (outc_ready)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    rx_taken <= u_props.rx_take;
    if (rst_n && u_props.prm_take) jobs <= jobs + 1;
    if (rst_n && u_props.outc_valid && outc_ready &&
        u_props.out_kind == `KPD_LDPC_OUT_MISSING) missing <= missing + 1;
  end

  // The beat at the front of rx carries the tag of the job in pairing most
  // of the time, and stays until rx takes a command.
  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle % 5000 == 4990) rst_n <= 1'b0;
      else rst_n <= cycle >= 3;
      if (!rst_n || rx_taken || u_props.rx_bound) begin
        pkt_valid <= 1'b0;
      end else if (!pkt_valid && ($urandom % 4) == 0) begin
        pkt_valid <= 1'b1;
        pkt_tag   <= (($urandom % 4) != 0) ? u_props.u_job.d_tag : ($urandom % 8);
      end
      job_valid <= ($urandom % 3) == 0;
      job_tag_pick <= $urandom % 8;
      for (entry = 0; entry < JOBS; entry = entry + 1) begin
        queue_valid[entry] <= ($urandom % 3) == 0;
        queue_tags[entry*TAG_W+:TAG_W] <= $urandom % 8;
      end
      rx_end_pick <= ($urandom % 3) == 0;
      rxc_ready <= ($urandom % 3) != 0;
      hqc_ready <= ($urandom % 3) != 0;
      outc_ready <= ($urandom % 3) != 0;
    end
    $display("tb_kpd_ldpc_job_props: %0d cycles, %0d jobs, %0d missing", CYCLES, jobs, missing);
    if (jobs < 200 || missing == 0) $error("too few jobs or no missing packet");
    $finish;
  end

endmodule
