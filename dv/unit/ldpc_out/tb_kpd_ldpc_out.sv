// Unit testbench of kpd_ldpc_out: two bench cores, report sources and sinks around one case
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_out;

  localparam int CMD_W = `KPD_LDPC_OUTC_W;
  localparam int WORD = `KPD_LDPC_HD_W;
  localparam int ADDR_W = `KPD_LDPC_HD_ADDR_W;
  localparam int SEQ_W = `KPD_LDPC_SEQ_W;
  localparam int ITER_W = `KPD_LDPC_ITER_W;
  localparam int BEAT_W = 153;
  localparam int MAX_CMDS = 4096;
  localparam int MAX_WORDS = 65536;
  localparam int MAX_BEATS = 65536;
  localparam longint WATCHDOG = 400_000;
  // a CB of 8448 bits is 66 reads
  localparam int PERF_CB_CYCLES = 70;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                outc_valid = 1'b0;
  wire                 outc_ready;
  logic [   CMD_W-1:0] outc_data = '0;
  logic [         1:0] hd_valid;
  logic [ 2*SEQ_W-1:0] hd_seq;
  logic [2*ITER_W-1:0] hd_iters;
  wire  [         1:0] hd_rd_en;
  wire  [2*ADDR_W-1:0] hd_rd_addr;
  logic [  2*WORD-1:0] hd_rd_data;
  wire  [         1:0] hd_release;
  logic                rx_done_valid = 1'b0;
  wire                 rx_done_ready;
  logic                rx_done_short = 1'b0;
  logic                rx_done_long = 1'b0;
  logic                hq_done_valid = 1'b0;
  wire                 hq_done_ready;
  logic                hq_done_read_error = 1'b0;
  logic                hq_done_write_error = 1'b0;
  wire                 tb_tvalid;
  logic                tb_tready = 1'b0;
  wire  [       127:0] tb_tdata;
  wire  [        15:0] tb_tkeep;
  wire  [         7:0] tb_tuser;
  wire                 tb_tlast;
  wire                 sts_tvalid;
  logic                sts_tready = 1'b0;
  wire  [        63:0] sts_tdata;

  always #1 clk = ~clk;

  kpd_ldpc_out dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .outc_valid         (outc_valid),
      .outc_ready         (outc_ready),
      .outc_data          (outc_data),
      .hd_valid           (hd_valid),
      .hd_seq             (hd_seq),
      .hd_iters           (hd_iters),
      .hd_rd_en           (hd_rd_en),
      .hd_rd_addr         (hd_rd_addr),
      .hd_rd_data         (hd_rd_data),
      .hd_release         (hd_release),
      .rx_done_valid      (rx_done_valid),
      .rx_done_ready      (rx_done_ready),
      .rx_done_short      (rx_done_short),
      .rx_done_long       (rx_done_long),
      .hq_done_valid      (hq_done_valid),
      .hq_done_ready      (hq_done_ready),
      .hq_done_read_error (hq_done_read_error),
      .hq_done_write_error(hq_done_write_error),
      .m_axis_tb_tvalid   (tb_tvalid),
      .m_axis_tb_tready   (tb_tready),
      .m_axis_tb_tdata    (tb_tdata),
      .m_axis_tb_tkeep    (tb_tkeep),
      .m_axis_tb_tuser    (tb_tuser),
      .m_axis_tb_tlast    (tb_tlast),
      .m_axis_sts_tvalid  (sts_tvalid),
      .m_axis_sts_tready  (sts_tready),
      .m_axis_sts_tdata   (sts_tdata)
  );

  // ---------------------------------------------------------------------
  // case files
  // ---------------------------------------------------------------------
  logic [ CMD_W-1:0] cmds      [ MAX_CMDS];
  logic [  WORD-1:0] cb_words  [MAX_WORDS];
  logic [      31:0] cb_info   [ MAX_CMDS];
  logic [       1:0] rx_reports[ MAX_CMDS];
  logic [       1:0] hq_reports[ MAX_CMDS];
  logic [BEAT_W-1:0] exp_beats [MAX_BEATS];
  logic [      63:0] exp_sts   [ MAX_CMDS];
  logic [      31:0] sizes     [        7];
  int n_cmds, n_cbs, n_rx, n_hq, n_beats, n_sts;

  string case_dir;
  string mode_name;
  bit perf;
  int unsigned seed;

  // ---------------------------------------------------------------------
  // bookkeeping
  // ---------------------------------------------------------------------
  longint cycle = 0;
  int errors = 0;
  int failed = 0;
  string first_error = "";

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    if (errors < 8) $display("  [%0d] %s", cycle, msg);
    if (errors == 0) first_error = msg;
    errors++;
  endfunction

  function automatic void report(string name, int count);
    if (count == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, count);
      failed++;
    end
  endfunction

  // ---------------------------------------------------------------------
  // traffic settings, drawn per seed and changed every few hundred cycles
  // ---------------------------------------------------------------------
  int tb_ready_pct = 100;
  int sts_ready_pct = 100;
  int cmd_pct = 100;
  int decode_max = 0;
  int report_late_pct = 0;

  always @(posedge clk) begin
    if (!perf && cycle % 300 == 0) begin
      tb_ready_pct  <= pick_pct();
      sts_ready_pct <= pick_pct();
      cmd_pct       <= pick_pct();
    end
  end

  function automatic int pick_pct();
    case ($urandom_range(
        0, 4
    ))
      0: return 100;
      1: return 80;
      2: return 50;
      3: return 20;
      default: return 5;
    endcase
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // ---------------------------------------------------------------------
  // command source
  // ---------------------------------------------------------------------
  int cmd_index = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (outc_valid && outc_ready) cmd_index <= cmd_index + 1;
      if (!outc_valid || outc_ready) begin
        automatic int next = cmd_index + ((outc_valid && outc_ready) ? 1 : 0);
        if (next < n_cmds && chance(cmd_pct)) begin
          outc_valid <= 1'b1;
          outc_data  <= cmds[next];
        end else begin
          outc_valid <= 1'b0;
          outc_data  <= 'x;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // bench cores: take CBs in order, first free core first, decode for a
  // random time and hold the hard decisions until released
  // ---------------------------------------------------------------------
  int next_cb = 0;
  bit dec_busy[2];
  int dec_cb[2];
  int dec_timer[2];
  bit hold_valid[2];
  int hold_cb[2];
  int released = 0;
  int out_of_order = 0;
  int finished_order = 0;
  logic [WORD-1:0] rd_data_reg[2];

  // mostly short, with long ones that let the other core finish first
  function automatic int decode_time();
    if (perf) return 0;
    return chance(30) ? $urandom_range(decode_max / 2, decode_max) : $urandom_range(0, 30);
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      hd_valid[k] = hold_valid[k];
      hd_seq[k*SEQ_W+:SEQ_W] = hold_valid[k] ? SEQ_W'(hold_cb[k] % 16) : '0;
      hd_iters[k*ITER_W+:ITER_W] = hold_valid[k] ? ITER_W'(cb_info[hold_cb[k]][5:0]) : '0;
      hd_rd_data[k*WORD+:WORD] = rd_data_reg[k];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 2; k++) begin
        dec_busy[k]   = 1'b0;
        hold_valid[k] = 1'b0;
        rd_data_reg[k] <= 'x;
      end
    end else begin
      automatic int taken = next_cb;
      for (int k = 0; k < 2; k++) begin
        // reads, data one cycle later
        if (hd_rd_en[k]) begin
          automatic int addr = int'(hd_rd_addr[k*ADDR_W+:ADDR_W]);
          automatic int words = int'(cb_info[hold_cb[k]][15:8]);
          if (!hold_valid[k]) fail($sformatf("read of core %0d while it holds no CB", k));
          if (addr >= words) fail($sformatf("read of word %0d of a %0d-word CB", addr, words));
          rd_data_reg[k] <= cb_words[int'(cb_info[hold_cb[k]][31:16])+addr];
        end else begin
          rd_data_reg[k] <= {$urandom, $urandom, $urandom, $urandom};
        end
        if (hd_release[k]) begin
          if (!hold_valid[k]) fail($sformatf("release of core %0d while it holds no CB", k));
          if (hold_cb[k] != released)
            fail($sformatf("CB %0d released, %0d expected", hold_cb[k], released));
          released++;
          hold_valid[k] = 1'b0;
        end
        // decoding done, the hard decisions wait for a free buffer
        if (dec_busy[k]) begin
          if (dec_timer[k] > 0) dec_timer[k]--;
          else if (!hold_valid[k]) begin
            hold_valid[k] = 1'b1;
            hold_cb[k] = dec_cb[k];
            dec_busy[k] = 1'b0;
            if (dec_cb[k] != finished_order) out_of_order++;
            finished_order = dec_cb[k] + 1;
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (!dec_busy[k] && taken < n_cbs) begin
          dec_busy[k] = 1'b1;
          dec_cb[k] = taken;
          dec_timer[k] = decode_time();
          taken++;
        end
      end
      next_cb <= taken;
    end
  end

  // ---------------------------------------------------------------------
  // rx and harq reports, early or late
  // ---------------------------------------------------------------------
  int rx_index = 0;
  int hq_index = 0;
  int rx_wait = 0;
  int hq_wait = 0;

  function automatic int report_delay();
    if (perf) return 0;
    return chance(report_late_pct) ? $urandom_range(100, 900) : $urandom_range(0, 6);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_done_valid && rx_done_ready) begin
        rx_done_valid <= 1'b0;
        rx_index <= rx_index + 1;
        rx_wait <= report_delay();
      end else if (!rx_done_valid && rx_index < n_rx) begin
        if (rx_wait > 0) rx_wait <= rx_wait - 1;
        else begin
          rx_done_valid <= 1'b1;
          {rx_done_long, rx_done_short} <= rx_reports[rx_index];
        end
      end
      if (hq_done_valid && hq_done_ready) begin
        hq_done_valid <= 1'b0;
        hq_index <= hq_index + 1;
        hq_wait <= report_delay();
      end else if (!hq_done_valid && hq_index < n_hq) begin
        if (hq_wait > 0) hq_wait <= hq_wait - 1;
        else begin
          hq_done_valid <= 1'b1;
          {hq_done_write_error, hq_done_read_error} <= hq_reports[hq_index];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // sinks and monitors
  // ---------------------------------------------------------------------
  int beat_index = 0;
  int sts_index = 0;
  int lasts_seen = 0;
  int decoded_seen = 0;
  int beat_errors = 0;
  int sts_errors = 0;
  int tb_stalls = 0;
  int sts_stalls = 0;
  int reports_before_data = 0;
  int reports_after_data = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      tb_tready  <= perf ? 1'b1 : chance(tb_ready_pct);
      sts_tready <= perf ? 1'b1 : chance(sts_ready_pct);
      if (tb_tvalid && !tb_tready) tb_stalls++;
      if (sts_tvalid && !sts_tready) sts_stalls++;
      if (tb_tvalid && tb_tready) begin
        if (beat_index >= n_beats) begin
          fail("TB beat past the expected ones");
          beat_errors++;
        end else if ({tb_tlast, tb_tuser, tb_tkeep, tb_tdata} !== exp_beats[beat_index]) begin
          fail($sformatf(
               "beat %0d: last %0b tag %02x keep %04x data %032x, expected %039x",
               beat_index,
               tb_tlast,
               tb_tuser,
               tb_tkeep,
               tb_tdata,
               exp_beats[beat_index]
               ));
          beat_errors++;
        end
        if (tb_tlast) lasts_seen++;
        beat_index++;
      end
      if (sts_tvalid && sts_tready) begin
        if (sts_index >= n_sts) begin
          fail("status beat past the expected ones");
          sts_errors++;
        end else if (sts_tdata !== exp_sts[sts_index]) begin
          fail($sformatf(
               "status %0d: %016x, expected %016x", sts_index, sts_tdata, exp_sts[sts_index]));
          sts_errors++;
        end
        if (sts_tdata[`KPD_LDPC_S_DECODED]) begin
          decoded_seen++;
          if (lasts_seen < decoded_seen) begin
            fail($sformatf("status %0d before its last data beat", sts_index));
            sts_errors++;
          end
        end
        sts_index++;
      end
      // reports of decoded jobs seen before and after the job's data ended
      if (rx_done_valid && rx_done_ready && !rx_reports[rx_index][0]) begin
        if (lasts_seen > decoded_seen) reports_after_data++;
        else reports_before_data++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // throughput: cycles from a CB's first read to its release
  // ---------------------------------------------------------------------
  longint cb_first_read = -1;
  int longest_cb = 0;
  int reads_in_cb = 0;
  int perf_cb_errors = 0;

  always @(posedge clk) begin
    if (rst_n && |hd_rd_en) begin
      if (cb_first_read < 0) cb_first_read = cycle;
      reads_in_cb++;
    end
    if (rst_n && |hd_release) begin
      automatic int span = int'(cycle - cb_first_read);
      if (reads_in_cb == 66 && span > longest_cb) longest_cb = span;
      cb_first_read = -1;
      reads_in_cb   = 0;
    end
  end

  // ---------------------------------------------------------------------
  // run
  // ---------------------------------------------------------------------
  longint data_start;
  longint data_end;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    perf = $test$plusargs("perf");
    mode_name = perf ? "throughput case" : "random";
    void'($urandom(seed));
    $readmemh({case_dir, "/sizes.hex"}, sizes);
    n_cmds  = int'(sizes[0]);
    n_cbs   = int'(sizes[1]);
    n_rx    = int'(sizes[3]);
    n_hq    = int'(sizes[4]);
    n_beats = int'(sizes[5]);
    n_sts   = int'(sizes[6]);
    $readmemh({case_dir, "/cmds.hex"}, cmds);
    if (sizes[2] != 0) $readmemh({case_dir, "/cb_words.hex"}, cb_words);
    if (n_cbs != 0) $readmemh({case_dir, "/cb_info.hex"}, cb_info);
    if (n_rx != 0) $readmemh({case_dir, "/rx.hex"}, rx_reports);
    if (n_hq != 0) $readmemh({case_dir, "/hq.hex"}, hq_reports);
    if (n_beats != 0) $readmemh({case_dir, "/tb.hex"}, exp_beats);
    $readmemh({case_dir, "/sts.hex"}, exp_sts);
    decode_max = perf ? 0 : (chance(50) ? 150 : 400);
    report_late_pct = perf ? 0 : 25;
    $display("kpd_ldpc_out unit test, %s, seed %0d: %0d commands, %0d CBs, %0d beats, %0d statuses",
             mode_name, seed, n_cmds, n_cbs, n_beats, n_sts);
    $display("decode time up to %0d cycles", decode_max);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    data_start = cycle;
    while ((beat_index < n_beats || sts_index < n_sts) && cycle < WATCHDOG) @(posedge clk);
    data_end = cycle;
    repeat (100) @(posedge clk);

    if (cycle >= WATCHDOG)
      fail($sformatf(
           "watchdog: %0d of %0d beats and %0d of %0d statuses",
           beat_index,
           n_beats,
           sts_index,
           n_sts
           ));
    if (beat_index != n_beats) fail($sformatf("%0d beats, %0d expected", beat_index, n_beats));
    if (sts_index != n_sts) fail($sformatf("%0d statuses, %0d expected", sts_index, n_sts));
    if (cmd_index != n_cmds) fail($sformatf("%0d commands taken of %0d", cmd_index, n_cmds));
    if (released != n_cbs) fail($sformatf("%0d CBs released of %0d", released, n_cbs));
    if (rx_index != n_rx || hq_index != n_hq) fail("reports left unread");
    report($sformatf("ldpc_out %s seed %0d: every beat, status and release", mode_name, seed),
           errors);

    if (perf) begin
      $display("longest 8448-bit CB: %0d cycles from first read to release (limit %0d)",
               longest_cb, PERF_CB_CYCLES);
      errors = 0;
      first_error = "";
      if (longest_cb == 0) fail("no 8448-bit CB was measured");
      if (longest_cb > PERF_CB_CYCLES) fail($sformatf("8448-bit CB took %0d cycles", longest_cb));
      // four TBs of 66, 66, 7 x 60 and 66 words, one end token each
      if (data_end - data_start > 66 * 3 + 7 * 60 + 4 + 40)
        fail($sformatf("whole case took %0d cycles", data_end - data_start));
      $display("whole case: %0d cycles for %0d beats", data_end - data_start, n_beats);
      report("ldpc_out throughput", errors);
    end else begin
      $display("%0d CBs finished out of order, %0d TB and %0d status stall cycles", out_of_order,
               tb_stalls, sts_stalls);
      $display("%0d rx reports of decoded jobs before their data ended, %0d after",
               reports_before_data, reports_after_data);
      errors = 0;
      first_error = "";
      if (out_of_order == 0 && decode_max > 0) fail("no CB finished out of order");
      if (tb_stalls == 0 || sts_stalls == 0) fail("no backpressure on one of the outputs");
      if (reports_before_data == 0 || reports_after_data == 0)
        fail("reports not both early and late");
      report($sformatf("ldpc_out random seed %0d: cases reached", seed), errors);
    end
    if (failed != 0) $fatal(1, "kpd_ldpc_out unit test failed");
    $finish;
  end

endmodule
