// kpd_ldpc_core smoke bench
//
// Reads the vectors of ldpc_vectors.py (+vectors=FILE), hands each CB to the
// core, serves the column loads from a model of the CB buffer (words
// w..w+15 two cycles after the request), reads the hard decisions back and
// compares them with the encoded information bits. The next CB is handed
// over while the previous one's hard decisions still wait for their
// release, and releases come after random delays (+hold=N for longer ones).
// Per CB it prints one STAT line: cycles from the first column load
// request to hd_valid, and per iteration the circulant and stall cycles.
`timescale 1ns / 1ps
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_core;

  reg clk = 1'b0;
  always #1 clk = ~clk;
  reg rst_n = 1'b0;

  reg                            cb_valid = 1'b0;
  wire                           cb_ready;
  reg  [   `KPD_LDPC_CBP_W-1:0] cb_params = 0;
  wire                           ld_en;
  wire [  `KPD_LDPC_WORD_W-1:0] ld_word;
  reg  [  `KPD_LDPC_LOAD_W-1:0] ld_data;
  wire                           ld_done;
  wire                           hd_valid;
  wire [   `KPD_LDPC_SEQ_W-1:0] hd_seq;
  wire [  `KPD_LDPC_ITER_W-1:0] hd_iters;
  reg                            hd_rd_en = 1'b0;
  reg  [`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr = 0;
  wire [    `KPD_LDPC_HD_W-1:0] hd_rd_data;
  reg                            hd_release = 1'b0;

  kpd_ldpc_core dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cb_valid  (cb_valid),
      .cb_ready  (cb_ready),
      .cb_params (cb_params),
      .ld_en     (ld_en),
      .ld_word   (ld_word),
      .ld_data   (ld_data),
      .ld_done   (ld_done),
      .hd_valid  (hd_valid),
      .hd_seq    (hd_seq),
      .hd_iters  (hd_iters),
      .hd_rd_en  (hd_rd_en),
      .hd_rd_addr(hd_rd_addr),
      .hd_rd_data(hd_rd_data),
      .hd_release(hd_release)
  );

  // ---------------------------------------------------------- CB buffer model
  reg [255:0] cbbuf[0:1023];
  reg [  9:0] req_w1, req_w2;
  reg         req_v1 = 1'b0, req_v2 = 1'b0;
  integer     k;
  always @(posedge clk) begin
    req_v1 <= ld_en;
    req_w1 <= ld_word;
    req_v2 <= req_v1;
    req_w2 <= req_w1;
  end
  always @(*) begin
    for (k = 0; k < 16; k = k + 1) ld_data[256*k+:256] = cbbuf[(req_w2+k) & 10'h3ff];
  end

  // ---------------------------------------------------------- cases
  localparam MAXC = 64;
  integer fd, ncases, errors, cyc;
  reg [127:0] exp_hd[0:MAXC-1][0:65];
  integer     exp_kp[0:MAXC-1];
  integer     exp_mi[0:MAXC-1];
  integer     exp_et[0:MAXC-1];
  integer     exp_seq[0:MAXC-1];
  integer     hold;
  integer     fed = 0;

  always @(posedge clk) cyc <= rst_n ? cyc + 1 : 0;

  // statistics of the CB in the core (one at a time in the read pipeline)
  integer t_ld, t_it[0:63], n_edges[0:63], t_hd_first, cur_it, st_case, hdwait;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.accept) begin
        t_ld = -1;
        cur_it = -1;
        hdwait = 0;
        for (k = 0; k < 64; k = k + 1) n_edges[k] = 0;
      end
      if (ld_en && t_ld < 0) t_ld = cyc;
      if (dut.i_go && !dut.i_hd) begin
        if (dut.i_first && dut.i_row == 0) begin
          cur_it = cur_it + 1;
          t_it[cur_it] = cyc;
        end
        n_edges[cur_it] = n_edges[cur_it] + 1;
      end
      if (dut.i_go && dut.i_hd && dut.i_first) t_hd_first = cyc;
      if (dut.mode == 3'd3 && hd_valid) hdwait = 1;
    end
  end

  // +dump: every write-pass APP write, lanes below Zc
  integer dump_on = 0;
  initial if ($test$plusargs("dump")) dump_on = 1;
  always @(posedge clk) begin
    if (dump_on != 0 && dut.ws_valid && dut.ws_wp) begin
      $write("W %0d", dut.ws_col);
      for (k = 0; k < dut.p_zc; k = k + 1) $write(" %0d", dut.ws_data[10*k+:10]);
      $write("\n");
    end
  end

  reg [6:0] dcol1, dcol2, dcol3, dcol4;
  always @(posedge clk) begin
    dcol1 <= dut.i_col; dcol2 <= dcol1; dcol3 <= dcol2; dcol4 <= dcol3;
    if (dump_on != 0 && dut.s4_valid && !dut.s4_hd) begin
      $write("R %0d %0d %0d", dut.s4_row, dut.s4_k, dcol4);
      for (k = 0; k < dut.p_zc; k = k + 1) $write(" %0d", dut.s4_a[10*k+:10]);
      $write("\n");
    end
  end

  always @(posedge clk) begin
    if (dump_on != 0 && dut.w1_valid) begin
      $display("X k=%0d vpar=%0d col=%0d v0=%0d v1=%0d m1=%0d m2=%0d pos=%0d sp=%0d t=%0d", dut.w1_k, dut.w1_vpar, dut.w1_col,
        dut.v2c_rd[9:0], dut.v2c_rd[19:10], dut.u_cnu.g_lane[0].min1[dut.w1_vpar], dut.u_cnu.g_lane[0].min2[dut.w1_vpar],
        dut.u_cnu.g_lane[0].pos[dut.w1_vpar], dut.u_cnu.g_lane[0].sp[dut.w1_vpar], cyc);
    end
    if (dump_on != 0 && dut.s6_valid && !dut.s6_hd)
      $display("A k=%0d vpar=%0d first=%0d mag=%0d t=%0d", dut.s6_k, dut.s6_vpar, dut.s6_first, dut.u_cnu.mag_q[0], cyc);
  end

  task automatic report_stats(input integer c, input integer t_valid);
    integer j;
    begin
      $write("STAT case=%0d cycles=%0d hdwait=%0d iters=%0d", c, t_valid - t_ld, hdwait, cur_it + 1);
      for (j = 0; j <= cur_it; j = j + 1)
        $write(" it%0d=%0d/%0d", j, n_edges[j],
               ((j == cur_it) ? t_hd_first : t_it[j+1]) - t_it[j] - n_edges[j]);
      $write("\n");
    end
  endtask

  // feeder: one CB after the other, as soon as the core is ready
  initial begin : feeder
    reg [255:0] w;
    reg [127:0] x;
    reg [95:0] cbp;
    integer c, j, kp, nw, mi, et, sq, r;
    string vf;
    if (!$value$plusargs("vectors=%s", vf)) vf = "vectors.txt";
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    errors = 0;
    fd = $fopen(vf, "r");
    if (fd == 0) begin
      $display("FAIL ldpc_core: no vectors %s", vf);
      $finish;
    end
    r = $fscanf(fd, "%d", ncases);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (c = 0; c < ncases; c = c + 1) begin
      r = $fscanf(fd, "%h %d %d %d %d %d", cbp, kp, nw, mi, et, sq);
      for (j = 0; j < nw; j = j + 1) begin
        r = $fscanf(fd, "%h", w);
        cbbuf[j] = w;
      end
      for (j = 0; j < (kp + 127) / 128; j = j + 1) begin
        r = $fscanf(fd, "%h", x);
        exp_hd[c][j] = x;
      end
      exp_kp[c] = kp;
      exp_mi[c] = mi;
      exp_et[c] = et;
      exp_seq[c] = sq;
      @(posedge clk);
      while (!cb_ready) @(posedge clk);
      cb_valid  <= 1'b1;
      cb_params <= cbp[`KPD_LDPC_CBP_W-1:0];
      @(posedge clk);
      while (!cb_ready) @(posedge clk);
      cb_valid <= 1'b0;
      fed = c + 1;
      // the buffer is owned until ld_done
      while (!ld_done) @(posedge clk);
    end
  end

  // checker: reads the hard decisions of each CB in order and releases
  initial begin : hd_checker
    integer c, j, b, bad, nw, t_valid;
    reg [127:0] bmask;
    @(posedge rst_n);
    wait (fed > 0);
    for (c = 0; c < ncases; c = c + 1) begin
      while (!hd_valid) @(posedge clk);
      t_valid = cyc;
      report_stats(c, t_valid);
      bad = 0;
      if (hd_seq != exp_seq[c][3:0]) begin
        $display("FAIL ldpc_core case %0d: hd_seq %0d, expected %0d", c, hd_seq, exp_seq[c]);
        bad = 1;
      end
      if ((exp_et[c] == 0 && hd_iters != exp_mi[c]) ||
          (hd_iters == 0) || (hd_iters > exp_mi[c])) begin
        $display("FAIL ldpc_core case %0d: hd_iters %0d, max %0d et %0d", c, hd_iters,
                 exp_mi[c], exp_et[c]);
        bad = 1;
      end
      nw = (exp_kp[c] + 127) / 128;
      for (j = 0; j < nw; j = j + 1) begin
        @(posedge clk);
        hd_rd_en   <= 1'b1;
        hd_rd_addr <= j[6:0];
        @(posedge clk);
        hd_rd_en <= 1'b0;
        @(negedge clk);
        for (b = 0; b < 128; b = b + 1) begin
          bmask[b] = ((128 * j + b) < exp_kp[c]);
        end
        if ((hd_rd_data & bmask) !== (exp_hd[c][j] & bmask)) begin
          if (bad < 4)
            $display("FAIL ldpc_core case %0d word %0d: got %h expected %h", c, j,
                     hd_rd_data & bmask, exp_hd[c][j] & bmask);
          bad = bad + 1;
        end
      end
      if (bad == 0) $display("PASS ldpc_core case %0d iters %0d", c, hd_iters);
      else errors = errors + 1;
      repeat ((c % 3) * 7 + hold) @(posedge clk);
      if (!hd_valid) begin
        $display("FAIL ldpc_core case %0d: hd_valid fell before the release", c);
        errors = errors + 1;
      end
      @(posedge clk);
      hd_release <= 1'b1;
      @(posedge clk);
      hd_release <= 1'b0;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (errors == 0) $display("PASS ldpc_core all %0d cases", ncases);
    else $display("FAIL ldpc_core %0d of %0d cases", errors, ncases);
    $finish;
  end

  // Cycle watchdog. The test's longest run (16 CBs, +hold=2500) takes about
  // 43,000 cycles, and a CB may wait for its release up to hold cycles more.
  initial begin : watchdog
    integer limit;
    if (!$value$plusargs("hold=%d", limit)) limit = 0;
    limit = 200000 + MAXC * limit;
    repeat (limit) @(posedge clk);
    $display("FAIL ldpc_core: timeout");
    $finish;
  end

endmodule
