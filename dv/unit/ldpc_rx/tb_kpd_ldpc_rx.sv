// Unit testbench of kpd_ldpc_rx: job, harq, core and out models around the DUT
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_rx;

  localparam int RXC_W = `KPD_LDPC_RXC_W;
  localparam int CBP_W = `KPD_LDPC_CBP_W;
  localparam int WORD_W = `KPD_LDPC_WORD_W;
  localparam int LOAD_W = `KPD_LDPC_LOAD_W;
  localparam int DATA_W = `KPD_LDPC_AXI_DATA_W;
  // requests are driven one edge before the DUT samples them
  localparam int LATENCY = `KPD_LDPC_LOAD_LATENCY + 1;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                tvalid = 1'b0;
  wire                 tready;
  logic [  DATA_W-1:0] tdata = '0;
  logic [         7:0] tuser = '0;
  logic                tlast = 1'b0;
  wire                 pkt_valid;
  wire  [         7:0] pkt_tag;
  logic                rxc_valid = 1'b0;
  wire                 rxc_ready;
  logic [   RXC_W-1:0] rxc_data = '0;
  logic                hq_rd_valid = 1'b0;
  wire                 hq_rd_ready;
  logic [  DATA_W-1:0] hq_rd_data = '0;
  wire                 hq_wr_valid;
  logic                hq_wr_ready = 1'b0;
  wire  [  DATA_W-1:0] hq_wr_data;
  wire  [         1:0] cb_valid;
  logic [         1:0] cb_ready = '0;
  wire  [   CBP_W-1:0] cb_params;
  logic [         1:0] ld_en = '0;
  logic [2*WORD_W-1:0] ld_word = '0;
  wire  [2*LOAD_W-1:0] ld_data;
  logic [         1:0] ld_done = '0;
  wire                 rx_done_valid;
  logic                rx_done_ready = 1'b0;
  wire                 rx_done_short;
  wire                 rx_done_long;

  always #1.111 clk = ~clk;

  kpd_ldpc_rx dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(tvalid),
      .s_axis_llr_tready(tready),
      .s_axis_llr_tdata (tdata),
      .s_axis_llr_tuser (tuser),
      .s_axis_llr_tlast (tlast),
      .pkt_valid        (pkt_valid),
      .pkt_tag          (pkt_tag),
      .rxc_valid        (rxc_valid),
      .rxc_ready        (rxc_ready),
      .rxc_data         (rxc_data),
      .hq_rd_valid      (hq_rd_valid),
      .hq_rd_ready      (hq_rd_ready),
      .hq_rd_data       (hq_rd_data),
      .hq_wr_valid      (hq_wr_valid),
      .hq_wr_ready      (hq_wr_ready),
      .hq_wr_data       (hq_wr_data),
      .cb_valid         (cb_valid),
      .cb_ready         (cb_ready),
      .cb_params        (cb_params),
      .ld_en            (ld_en),
      .ld_word          (ld_word),
      .ld_data          (ld_data),
      .ld_done          (ld_done),
      .rx_done_valid    (rx_done_valid),
      .rx_done_ready    (rx_done_ready),
      .rx_done_short    (rx_done_short),
      .rx_done_long     (rx_done_long)
  );

  // ---------------------------------------------------------------------
  // case files
  // ---------------------------------------------------------------------
  string case_dir;
  string name;
  int    seed = 1;
  bit    perf = 1'b0;
  int jobs_count, beats_count, stored_count, written_count, cbs_count, perf_count;

  int                  job_tag     [$];
  int                  job_commands[$];
  logic   [ RXC_W-1:0] commands    [$];
  int                  beat_tag    [$];
  bit                  beat_last   [$];
  logic   [DATA_W-1:0] beat_data   [$];
  int                  beat_job    [$];
  logic   [DATA_W-1:0] stored      [$];
  logic   [DATA_W-1:0] written     [$];
  logic   [ CBP_W-1:0] cb_expect   [$];
  int                  cb_len      [$];
  int                  cb_first    [$];
  logic   [DATA_W-1:0] load_words  [$];
  bit                  report_short[$];
  bit                  report_long [$];
  string               perf_label  [$];
  int                  perf_first  [$];
  int                  perf_last   [$];
  int                  perf_target [$];
  longint              beat_cycle  [$];

  int                  errors = 0;
  longint              cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic read_case();
    int fd;
    int tag, count, last, length, short_flag, long_flag, first, final_beat, target;
    logic [RXC_W-1:0] command;
    logic [DATA_W-1:0] data;
    logic [CBP_W-1:0] cbp;
    string label;
    fd = $fopen({case_dir, "/sizes.txt"}, "r");
    if (fd == 0) $fatal(1, "no case files in %s", case_dir);
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d",
        jobs_count,
        beats_count,
        stored_count,
        written_count,
        cbs_count,
        perf_count
    ));
    $fclose(fd);
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    for (int job = 0; job < jobs_count; job++) begin
      void'($fscanf(fd, "%h %h", tag, count));
      job_tag.push_back(tag);
      job_commands.push_back(count);
      for (int index = 0; index < count; index++) begin
        void'($fscanf(fd, "%h", command));
        commands.push_back(command);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/beats.txt"}, "r");
    for (int beat = 0; beat < beats_count; beat++) begin
      void'($fscanf(fd, "%h %h %h", tag, last, data));
      beat_tag.push_back(tag);
      beat_last.push_back(last != 0);
      beat_data.push_back(data);
      beat_cycle.push_back(-1);
    end
    $fclose(fd);
    // job of every beat, in order
    begin
      int job = 0;
      for (int beat = 0; beat < beats_count; beat++) begin
        while (job_tag[job] != beat_tag[beat]) job++;
        beat_job.push_back(job);
      end
    end
    fd = $fopen({case_dir, "/stored.txt"}, "r");
    for (int word = 0; word < stored_count; word++) begin
      void'($fscanf(fd, "%h", data));
      stored.push_back(data);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/written.txt"}, "r");
    for (int word = 0; word < written_count; word++) begin
      void'($fscanf(fd, "%h", data));
      written.push_back(data);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/loads.txt"}, "r");
    for (int cb = 0; cb < cbs_count; cb++) begin
      void'($fscanf(fd, "%h %h", cbp, length));
      cb_expect.push_back(cbp);
      cb_len.push_back(length);
      cb_first.push_back(load_words.size());
      for (int word = 0; word < length; word++) begin
        void'($fscanf(fd, "%h", data));
        load_words.push_back(data);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/reports.txt"}, "r");
    for (int job = 0; job < jobs_count; job++) begin
      void'($fscanf(fd, "%h %h", short_flag, long_flag));
      report_short.push_back(short_flag != 0);
      report_long.push_back(long_flag != 0);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/perf.txt"}, "r");
    for (int index = 0; index < perf_count; index++) begin
      void'($fscanf(fd, "%s %h %h %d", label, first, final_beat, target));
      perf_label.push_back(label);
      perf_first.push_back(first);
      perf_last.push_back(final_beat);
      perf_target.push_back(target);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------
  // random source, xorshift32
  // ---------------------------------------------------------------------
  int unsigned rng_state = 32'h1234_5678;
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction
  // true with probability percent / 100, always true in the rate run
  function automatic bit chance(input int percent);
    if (perf) return 1'b1;
    return (rnd() % 100) < percent;
  endfunction

  int reports_seen = 0;

  // ---------------------------------------------------------------------
  // LLR source
  // ---------------------------------------------------------------------
  int next_beat = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      int beat;
      beat = next_beat;
      if (tvalid && tready) begin
        beat_cycle[beat] = cycle;
        beat++;
        next_beat <= beat;
      end
      if (!tvalid || tready) begin
        // the rate run sends each job's packet once the previous jobs are reported
        if (beat < beats_count && chance(80) && (!perf || beat_job[beat] <= reports_seen)) begin
          tvalid <= 1'b1;
          tdata  <= beat_data[beat];
          tuser  <= beat_tag[beat][7:0];
          tlast  <= beat_last[beat];
        end else begin
          tvalid <= 1'b0;
        end
      end
    end else begin
      next_beat <= 0;
      tvalid    <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // job model: waits for the packet, then sends the job's commands
  // ---------------------------------------------------------------------
  int job_index = 0;
  int command_index = 0;
  int command_left = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (rxc_valid && rxc_ready) begin
        command_index <= command_index + 1;
        command_left  <= command_left - 1;
        rxc_valid     <= 1'b0;
        if (command_left == 1) job_index <= job_index + 1;
      end else if (rxc_valid) begin
        // held
      end else if (command_left > 0 && chance(70)) begin
        rxc_valid <= 1'b1;
        rxc_data  <= commands[command_index];
      end else if (command_left == 0 && job_index < jobs_count && pkt_valid) begin
        if (pkt_tag != job_tag[job_index][7:0]) begin
          fail($sformatf(
               "packet %02x at the input, job %0d has tag %02x",
               pkt_tag,
               job_index,
               job_tag[job_index]
               ));
        end else begin
          command_left <= job_commands[job_index];
        end
      end
    end else begin
      job_index     <= 0;
      command_index <= 0;
      command_left  <= 0;
      rxc_valid     <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // harq model
  // ---------------------------------------------------------------------
  int stored_index = 0;
  int written_index = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      int index;
      index = stored_index;
      if (hq_rd_valid && hq_rd_ready) begin
        index++;
        stored_index <= index;
      end
      if (!hq_rd_valid || hq_rd_ready) begin
        if (index < stored_count && chance(85)) begin
          hq_rd_valid <= 1'b1;
          hq_rd_data  <= stored[index];
        end else begin
          hq_rd_valid <= 1'b0;
        end
      end
      if (hq_wr_valid && hq_wr_ready) begin
        if (written_index >= written_count) fail("combined word beyond the expected ones");
        else if (hq_wr_data !== written[written_index])
          fail($sformatf(
               "combined word %0d: got %064x expected %064x",
               written_index,
               hq_wr_data,
               written[written_index]
               ));
        written_index <= written_index + 1;
      end
      hq_wr_ready <= chance(80);
    end else begin
      stored_index  <= 0;
      written_index <= 0;
      hq_rd_valid   <= 1'b0;
      hq_wr_ready   <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // core models
  // ---------------------------------------------------------------------
  int cbs_handed = 0;
  int cbs_freed = 0;
  int core_cb                 [2];
  int core_next               [2];
  int core_state              [2];  // 0 idle, 1 loading, 2 draining, 3 waiting to free
  int core_wait               [2];
  bit pipe_valid              [2]                                                      [LATENCY];
  int pipe_cb                 [2]                                                      [LATENCY];
  int pipe_word               [2]                                                      [LATENCY];
  bit ready0_free_prev = 1'b0;
  bit cb_valid1_prev = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < 2; core++) begin
        core_state[core] = 0;
        for (int stage = 0; stage < LATENCY; stage++) pipe_valid[core][stage] = 1'b0;
      end
      cbs_handed <= 0;
      cbs_freed = 0;
      cb_ready <= 2'b00;
      ld_en    <= 2'b00;
      ld_done  <= 2'b00;
    end else begin
      int handed;
      handed = cbs_handed;
      // core 0 takes the CB when both are free
      if (cb_valid[1] && !cb_valid1_prev && ready0_free_prev)
        fail("CB offered to core 1 while core 0 was free");
      cb_valid1_prev <= cb_valid[1];
      if (cb_valid == 2'b11) fail("CB offered to both cores");
      ready0_free_prev <= cb_ready[0] && (core_state[0] == 0);

      for (int core = 0; core < 2; core++) begin
        // load data two cycles after the request
        if (pipe_valid[core][LATENCY-1]) begin
          int cb, word;
          cb   = pipe_cb[core][LATENCY-1];
          word = pipe_word[core][LATENCY-1];
          for (int offset = 0; offset < 16; offset++) begin
            if (word + offset < cb_len[cb]) begin
              logic [DATA_W-1:0] got;
              got = ld_data[core*LOAD_W+offset*DATA_W+:DATA_W];
              if (got !== load_words[cb_first[cb]+word+offset])
                fail($sformatf(
                     "core %0d CB %0d word %0d: got %064x expected %064x",
                     core,
                     cb,
                     word + offset,
                     got,
                     load_words[cb_first[cb]+word+offset]
                     ));
            end
          end
        end
        for (int stage = LATENCY - 1; stage > 0; stage--) begin
          pipe_valid[core][stage] = pipe_valid[core][stage-1];
          pipe_cb[core][stage]    = pipe_cb[core][stage-1];
          pipe_word[core][stage]  = pipe_word[core][stage-1];
        end
        pipe_valid[core][0] = 1'b0;

        ld_en[core]   <= 1'b0;
        ld_done[core] <= 1'b0;
        case (core_state[core])
          0: begin
            if (cb_valid[core] && cb_ready[core]) begin
              if (handed >= cbs_count) begin
                fail("CB handed beyond the expected ones");
              end else if (cb_params !== cb_expect[handed]) begin
                fail($sformatf(
                     "CB %0d handed with parameters %021x, expected %021x",
                     handed,
                     cb_params,
                     cb_expect[handed]
                     ));
              end
              core_cb[core]    = handed;
              core_next[core]  = 0;
              core_state[core] = 1;
              handed++;
              cb_ready[core] <= 1'b0;
            end else begin
              cb_ready[core] <= chance(core == 0 ? 60 : 70);
            end
          end
          1: begin
            if (core_next[core] >= cb_len[core_cb[core]]) begin
              core_state[core] = 2;
              core_wait[core]  = perf ? 0 : int'(rnd() % 6);
            end else if (chance(75)) begin
              ld_en[core] <= 1'b1;
              ld_word[core*WORD_W+:WORD_W] <= core_next[core][WORD_W-1:0];
              pipe_valid[core][0] = 1'b1;
              pipe_cb[core][0]    = core_cb[core];
              pipe_word[core][0]  = core_next[core];
              core_next[core] += perf ? 16 : 1 + int'(rnd() % 16);
            end
          end
          2: begin
            if (core_wait[core] == 0) begin
              ld_done[core] <= 1'b1;
              core_state[core] = 3;
              core_wait[core]  = perf ? 0 : int'(rnd() % 8);
            end else begin
              core_wait[core]--;
            end
          end
          default: begin
            if (core_wait[core] == 0) begin
              core_state[core] = 0;
              cbs_freed++;
            end else begin
              core_wait[core]--;
            end
          end
        endcase
      end
      cbs_handed <= handed;
    end
  end

  // ---------------------------------------------------------------------
  // out model: per-job reports
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_done_valid && rx_done_ready) begin
        if (reports_seen >= jobs_count) fail("report beyond the expected ones");
        else if (rx_done_short !== report_short[reports_seen] ||
                 rx_done_long !== report_long[reports_seen])
          fail($sformatf(
               "job %0d report short %0d long %0d, expected %0d %0d",
               reports_seen,
               rx_done_short,
               rx_done_long,
               report_short[reports_seen],
               report_long[reports_seen]
               ));
        reports_seen <= reports_seen + 1;
      end
      rx_done_ready <= chance(70);
    end else begin
      reports_seen  <= 0;
      rx_done_ready <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // run
  // ---------------------------------------------------------------------
  longint watchdog;
  longint reset_at;
  initial begin
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "+case=<folder> missing");
    if (!$value$plusargs("name=%s", name)) name = "ldpc_rx";
    void'($value$plusargs("seed=%d", seed));
    perf = $test$plusargs("perf");
    rng_state = 32'h9E37_79B9 ^ seed;
    read_case();
    watchdog = 200_000 + 40 * (beats_count + stored_count + written_count + load_words.size());

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // reset in mid-traffic, after which the whole case runs again
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      while (cycle < reset_at) @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      $display("%s: reset at cycle %0d, the case runs again", name, reset_at);
    end

    while (cycle < watchdog && !(next_beat == beats_count && job_index == jobs_count &&
                                 written_index == written_count && cbs_freed == cbs_count &&
                                 reports_seen == jobs_count && stored_index == stored_count)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    if (cycle >= watchdog) begin
      fail($sformatf(
           "watchdog: beats %0d/%0d jobs %0d/%0d stored %0d/%0d written %0d/%0d CBs %0d/%0d reports %0d/%0d",
           next_beat,
           beats_count,
           job_index,
           jobs_count,
           stored_index,
           stored_count,
           written_index,
           written_count,
           cbs_freed,
           cbs_count,
           reports_seen,
           jobs_count
           ));
    end
    if (hq_wr_valid) fail("combined word left over");
    // failed assertions of the bound checkers count as errors
    if (dut.u_kpd_ldpc_rx_checker.failures + dut.g_buffer[0].u_buffer.u_kpd_ldpc_rx_buffer_checker.failures +
        dut.g_buffer[1].u_buffer.u_kpd_ldpc_rx_buffer_checker.failures != 0)
      fail("assertions of the checker failed");
    if (rx_done_valid) fail("report left over");

    $display("%s: %0d jobs, %0d beats, %0d CBs, %0d stored and %0d combined words, %0d cycles",
             name, jobs_count, beats_count, cbs_count, stored_count, written_count, cycle);

    if ($test$plusargs("dump_beats")) begin
      int fd;
      fd = $fopen("beat_cycles.txt", "w");
      for (int beat = 0; beat < beats_count; beat++)
      $fdisplay(fd, "%0d %0d", beat, beat_cycle[beat]);
      $fclose(fd);
    end

    // input rate over each measured CB
    for (int index = 0; index < perf_count; index++) begin
      longint first_cycle, last_cycle;
      real rate;
      first_cycle = beat_cycle[perf_first[index]];
      last_cycle  = beat_cycle[perf_last[index]];
      if (first_cycle < 0 || last_cycle < 0) begin
        $display("FAIL perf_%s (beats not taken)", perf_label[index]);
        errors++;
      end else begin
        rate = real'(perf_last[index] - perf_first[index] + 1) / real'(last_cycle - first_cycle + 1);
        if (rate * 100.0 >= real'(perf_target[index]))
          $display(
              "PASS perf_%s %.3f beats/cycle (target %0.2f)",
              perf_label[index],
              rate,
              perf_target[index] / 100.0
          );
        else begin
          $display("FAIL perf_%s %.3f beats/cycle (target %0.2f)", perf_label[index], rate,
                   perf_target[index] / 100.0);
          errors++;
        end
      end
    end

    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
      $fatal(1, "%s failed", name);
    end
  end

  final begin
    if (errors != 0) $display("%s finished with %0d errors", name, errors);
  end

endmodule
