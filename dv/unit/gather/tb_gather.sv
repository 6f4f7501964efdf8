// Gather unit testbench: LLR buffer model, random backpressure, beat compare
`timescale 1ns / 1ps
`include "kpd_defs.vh"

module tb_gather;

  localparam MAX_JOBS = 256;
  localparam MAX_BEATS = 8192;
  localparam ROWS = 4096;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [203:0] jobs [ 0:MAX_JOBS-1];
  reg [121:0] beats[0:MAX_BEATS-1];
  reg [  1:0] rels [ 0:MAX_JOBS-1];
  reg [108:0] mem  [     0:ROWS-1];

  integer n_jobs, n_beats, n_rels, n_reads;
  integer job_idx, beat_idx, rel_idx, read_count, errors, cycle;
  integer seed, ready_pct, job_pct;
  integer fd, status;
  integer first_beat_cycle, last_beat_cycle, cycle_limit;
  reg  [1023:0] dir;
  reg  [1023:0] name;

  reg           s_job_valid;
  wire          s_job_ready;
  wire [  63:0] s_job_desc;
  wire [ 127:0] s_job_geom;
  wire          s_job_buf_valid;
  wire [   1:0] s_job_buf;
  wire [   7:0] s_job_seq;
  wire          s_job_last;
  wire          rd_valid;
  reg           rd_ready;
  wire [   1:0] rd_buf;
  wire [   9:0] rd_row;
  reg           rd_resp_valid;
  reg  [ 107:0] rd_resp_data;
  reg           rd_resp_written;
  wire          rel_valid;
  wire [   1:0] rel_buf;
  wire          m_valid;
  reg           m_ready;
  wire [  95:0] m_llr;
  wire          m_first;
  wire          m_last;
  wire [   7:0] m_k;
  wire [   2:0] m_al;
  wire [   7:0] m_seq;

  wire [ 203:0] job_word = jobs[job_idx];
  assign s_job_desc      = job_word[63:0];
  assign s_job_geom      = job_word[191:64];
  assign s_job_buf_valid = job_word[192];
  assign s_job_buf       = job_word[194:193];
  assign s_job_seq       = job_word[202:195];
  assign s_job_last      = job_word[203];

  kpd_gather dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_job_valid    (s_job_valid),
      .s_job_ready    (s_job_ready),
      .s_job_desc     (s_job_desc),
      .s_job_geom     (s_job_geom),
      .s_job_buf_valid(s_job_buf_valid),
      .s_job_buf      (s_job_buf),
      .s_job_seq      (s_job_seq),
      .s_job_last     (s_job_last),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_buf         (rd_buf),
      .rd_row         (rd_row),
      .rd_resp_valid  (rd_resp_valid),
      .rd_resp_data   (rd_resp_data),
      .rd_resp_written(rd_resp_written),
      .rel_valid      (rel_valid),
      .rel_buf        (rel_buf),
      .m_valid        (m_valid),
      .m_ready        (m_ready),
      .m_llr          (m_llr),
      .m_first        (m_first),
      .m_last         (m_last),
      .m_k            (m_k),
      .m_al           (m_al),
      .m_seq          (m_seq)
  );

  // buffer model, two-cycle response
  reg         pipe1_valid;
  reg [108:0] pipe1_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe1_valid   <= 1'b0;
      rd_resp_valid <= 1'b0;
    end else begin
      pipe1_valid   <= rd_valid & rd_ready;
      pipe1_word    <= mem[{rd_buf, rd_row}];
      rd_resp_valid <= pipe1_valid;
      rd_resp_data  <= pipe1_valid ? pipe1_word[107:0] : {108{1'bx}};
      rd_resp_written <= pipe1_valid ? pipe1_word[108] : 1'bx;
    end
  end

  // compare
  reg [121:0] expect_word;
  integer lane, count;
  reg [95:0] mask;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (rd_valid & rd_ready) read_count <= read_count + 1;
      if (rel_valid) begin
        if (rel_idx >= n_rels || rel_buf !== rels[rel_idx]) begin
          if (errors < 5) $display("  release %0d: got buffer %0d", rel_idx, rel_buf);
          errors <= errors + 1;
        end
        rel_idx <= rel_idx + 1;
      end
      if (m_valid & m_ready & m_first & first_beat_cycle < 0) first_beat_cycle <= cycle;
      if (m_valid & m_ready & m_last) last_beat_cycle <= cycle;
      if (m_valid & m_ready) begin
        expect_word = beats[beat_idx];
        count = expect_word[100:96];
        mask = 96'd0;
        for (lane = 0; lane < 16; lane = lane + 1) if (lane < count) mask[lane*6+:6] = 6'h3f;
        if (beat_idx >= n_beats || (m_llr & mask) !== expect_word[95:0] ||
            m_seq !== expect_word[108:101] || m_al !== expect_word[111:109] ||
            m_k !== expect_word[119:112] || m_last !== expect_word[120] ||
            m_first !== expect_word[121]) begin
          if (errors < 5)
            $display(
                "  beat %0d: got f%0d l%0d k%0d al%0d seq%0d %h, want %h",
                beat_idx,
                m_first,
                m_last,
                m_k,
                m_al,
                m_seq,
                m_llr & mask,
                expect_word
            );
          errors <= errors + 1;
        end
        beat_idx <= beat_idx + 1;
      end
    end
  end

  // stimulus and backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      s_job_valid <= 1'b0;
      job_idx     <= 0;
    end else begin
      if (s_job_valid & s_job_ready) begin
        job_idx <= job_idx + 1;
        s_job_valid <= (job_idx + 1 < n_jobs) && ($urandom % 100 < job_pct);
      end else if (!s_job_valid) begin
        s_job_valid <= (job_idx < n_jobs) && ($urandom % 100 < job_pct);
      end
      rd_ready <= ($urandom % 100) < ready_pct;
      m_ready  <= ($urandom % 100) < ready_pct;
    end
  end

  initial begin
    errors = 0;
    beat_idx = 0;
    rel_idx = 0;
    read_count = 0;
    cycle = 0;
    first_beat_cycle = -1;
    last_beat_cycle = 0;
    rd_ready = 1'b0;
    m_ready = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/gather/vectors/random_mix";
    if (!$value$plusargs("name=%s", name)) name = "gather";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("jobrate=%d", job_pct)) job_pct = 80;
    if (!$value$plusargs("cycles_per_job=%d", cycle_limit)) cycle_limit = 0;
    status = $urandom(seed);
    fd = $fopen({dir, "/counts.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %0s: no vectors in %0s", name, dir);
      $finish;
    end
    status = $fscanf(fd, "%d %d %d %d", n_jobs, n_beats, n_rels, n_reads);
    $fclose(fd);
    $readmemh({dir, "/jobs.hex"}, jobs);
    $readmemh({dir, "/beats.hex"}, beats);
    if (n_rels > 0) $readmemh({dir, "/rel.hex"}, rels);
    $readmemh({dir, "/mem.hex"}, mem);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (beat_idx < n_beats && cycle < 200 * n_beats + 2000) @(posedge clk);
    repeat (20) @(posedge clk);
    if (beat_idx != n_beats) begin
      $display("  %0d of %0d beats after %0d cycles", beat_idx, n_beats, cycle);
      errors = errors + 1;
    end
    if (rel_idx != n_rels) begin
      $display("  %0d of %0d releases", rel_idx, n_rels);
      errors = errors + 1;
    end
    if (read_count != n_reads) begin
      $display("  %0d reads, expected %0d", read_count, n_reads);
      errors = errors + 1;
    end
    $display("  %0d cycles from the first to the last beat of %0d jobs",
             last_beat_cycle - first_beat_cycle, n_jobs);
    if (cycle_limit > 0 && last_beat_cycle - first_beat_cycle > cycle_limit * n_jobs) begin
      $display("  over %0d cycles a job", cycle_limit);
      errors = errors + 1;
    end
    if (errors == 0) $display("PASS %0s", name);
    else $display("FAIL %0s: %0d mismatches", name, errors);
    $finish;
  end
endmodule
