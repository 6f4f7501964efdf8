// Rate-recovery unit testbench: random backpressure, beat compare, latency
`timescale 1ns / 1ps
`include "kpd_defs.vh"

module tb_rr;

  localparam MAX_IN = 32768;
  localparam MAX_OUT = 16384;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [116:0] inputs [ 0:MAX_IN-1];
  reg [165:0] outputs[0:MAX_OUT-1];

  integer n_in, n_out, n_cand;
  integer in_idx, out_idx, errors, cycle, seed, ready_pct, valid_pct;
  integer fd, status;
  integer last_in_cycle, latency, latency_max, waiting;
  reg  [1023:0] dir;
  reg  [1023:0] name;

  reg           s_valid;
  wire          s_ready;
  wire [ 116:0] in_word = inputs[in_idx];
  wire          m_valid;
  reg           m_ready;
  wire [ 127:0] m_llr;
  wire [  15:0] m_frozen;
  wire          m_first;
  wire          m_last;
  wire [   3:0] m_nlog;
  wire [   7:0] m_k;
  wire [   7:0] m_seq;

  kpd_rr dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_llr   (in_word[95:0]),
      .s_first (in_word[116]),
      .s_last  (in_word[115]),
      .s_k     (in_word[114:107]),
      .s_al    (in_word[106:104]),
      .s_seq   (in_word[103:96]),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_llr   (m_llr),
      .m_frozen(m_frozen),
      .m_first (m_first),
      .m_last  (m_last),
      .m_nlog  (m_nlog),
      .m_k     (m_k),
      .m_seq   (m_seq)
  );

  reg [165:0] expect_word;
  reg         m_valid_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (s_valid & s_ready & in_word[115]) begin
        last_in_cycle <= cycle;
        waiting <= 1;
      end
      if (m_valid & waiting) begin
        latency = cycle - last_in_cycle;
        if (latency > latency_max) latency_max = latency;
        waiting <= 0;
      end
      if (m_valid & m_ready) begin
        expect_word = outputs[out_idx];
        if (out_idx >= n_out || m_llr !== expect_word[127:0] || m_frozen !== expect_word[143:128] ||
            m_seq !== expect_word[151:144] || m_k !== expect_word[159:152] ||
            m_nlog !== expect_word[163:160] || m_last !== expect_word[164] ||
            m_first !== expect_word[165]) begin
          if (errors < 5)
            $display(
                "  beat %0d: got f%0d l%0d n%0d k%0d seq%0d fz %h llr %h\n          want %h",
                out_idx,
                m_first,
                m_last,
                m_nlog,
                m_k,
                m_seq,
                m_frozen,
                m_llr,
                expect_word
            );
          errors <= errors + 1;
        end
        out_idx <= out_idx + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
      in_idx  <= 0;
    end else begin
      if (s_valid & s_ready) begin
        in_idx  <= in_idx + 1;
        s_valid <= (in_idx + 1 < n_in) && ($urandom % 100 < valid_pct);
      end else if (!s_valid) begin
        s_valid <= (in_idx < n_in) && ($urandom % 100 < valid_pct);
      end
      m_ready <= ($urandom % 100) < ready_pct;
    end
  end

  initial begin
    errors = 0;
    in_idx = 0;
    out_idx = 0;
    cycle = 0;
    latency_max = 0;
    waiting = 0;
    m_ready = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/rr/vectors/every_k_every_al";
    if (!$value$plusargs("name=%s", name)) name = "rr";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 80;
    status = $urandom(seed);
    fd = $fopen({dir, "/counts.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %0s: no vectors in %0s", name, dir);
      $finish;
    end
    status = $fscanf(fd, "%d %d %d", n_in, n_out, n_cand);
    $fclose(fd);
    $readmemh({dir, "/inputs.hex"}, inputs);
    $readmemh({dir, "/outputs.hex"}, outputs);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (out_idx < n_out && cycle < 400 * n_cand + 2000) @(posedge clk);
    repeat (20) @(posedge clk);
    if (out_idx != n_out) begin
      $display("  %0d of %0d beats after %0d cycles", out_idx, n_out, cycle);
      errors = errors + 1;
    end
    $display("  latency from last input to first output valid: at most %0d cycles", latency_max);
    if (latency_max > 40) begin
      $display("  latency over 40 cycles");
      errors = errors + 1;
    end
    if (errors == 0) $display("PASS %0s", name);
    else $display("FAIL %0s: %0d mismatches", name, errors);
    $finish;
  end

endmodule
