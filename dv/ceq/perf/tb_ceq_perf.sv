// kpd_ceq performance bench: input stalls by cause, run latency, output beats against the expected list
`include "kpd_ceq_defs.vh"

module tb_ceq_perf;

  localparam int Target = 64;
  localparam int BackpressureWindow = 64;
  localparam int BeatTimeout = 100000;
  localparam int MaxRuns = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                             psel = 1'b0;
  logic                             penable = 1'b0;
  logic                             pwrite = 1'b0;
  logic [    `KPD_CEQ_ADDR_W-1:0]   paddr = '0;
  logic [                   31:0]   pwdata = '0;
  logic                             pready;
  logic [                   31:0]   prdata;
  logic                             pslverr;
  logic                             re_tvalid = 1'b0;
  logic                             re_tready;
  logic [`KPD_CEQ_RE_TDATA_W-1:0]   re_tdata = '0;
  logic [`KPD_CEQ_RE_TUSER_W-1:0]   re_tuser = '0;
  logic                             re_tlast = 1'b0;
  logic                             llr_tvalid;
  logic                             llr_tready = 1'b1;
  logic [`KPD_CEQ_LLR_TDATA_W-1:0]  llr_tdata;
  logic [`KPD_CEQ_LLR_TUSER_W-1:0]  llr_tuser;
  logic                             llr_tlast;
  logic                             irq;

  kpd_ceq_top u_ceq (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (4'hF),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (pready),
      .s_apb_prdata     (prdata),
      .s_apb_pslverr    (pslverr),
      .s_axis_re_tvalid (re_tvalid),
      .s_axis_re_tready (re_tready),
      .s_axis_re_tdata  (re_tdata),
      .s_axis_re_tuser  (re_tuser),
      .s_axis_re_tlast  (re_tlast),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tdata (llr_tdata),
      .m_axis_llr_tuser (llr_tuser),
      .m_axis_llr_tlast (llr_tlast),
      .irq              (irq)
  );

  typedef struct packed {
    logic [`KPD_CEQ_LLR_TUSER_W-1:0] tuser;
    logic                            tlast;
    bit                              run_last;
    bit                              has_data;
    logic [`KPD_CEQ_LLR_TDATA_W-1:0] tdata;
  } expected_beat_t;

  string case_name = "?";
  string measure = "throughput";
  string values = "structure";
  int errors = 0;
  longint cycle = 0;
  longint watchdog = 5000000;

  expected_beat_t expected[$];
  int expected_total = 0;
  int out_beats = 0;

  // stall accounting
  longint offered = 0;
  longint taken = 0;
  longint stall_backpressure = 0;
  longint stall_noise = 0;
  longint stall_other = 0;
  longint backpressure_cycles = 0;
  longint last_ready_low = -1000000;
  int noise_wait_worst = 0;
  int noise_waits = 0;
  int noise_second_beat = 0;
  int noise_by_position = 0;
  int other_episodes = 0;
  int run_beat = 0;
  int episode_length = 0;
  bit episode_status = 0;
  bit episode_backpressure = 0;
  int beats_since_tlast[4] = '{default: 2};
  logic [3:0] status_pending = '0;
  bit poll_enable = 0;
  bit apb_busy = 0;
  bit ready_random = 0;
  int ready_low_percent = 0;

  // latency: run-end input beats and the run's last LLR beat, matched in order
  longint run_end_cycle[MaxRuns];
  int runs_in = 0;
  int runs_out = 0;
  int latency_worst = 0;
  int latency_worst_run = -1;
  longint latency_sum = 0;
  bit out_pending = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR tb_ceq_perf %s cycle %0d: %s", case_name, cycle, text);
  endtask

  // output backpressure pattern, changed at the falling edge
  always @(negedge clk) begin
    if (ready_random) llr_tready <= ($urandom_range(99) >= ready_low_percent);
    else llr_tready <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog) begin
      $display("FAIL tb_ceq_perf %s: cycle watchdog at %0d cycles", case_name, watchdog);
      $fatal(1, "cycle watchdog");
    end
    if (rst_n) begin
      if (!llr_tready) begin
        last_ready_low <= cycle;
        backpressure_cycles <= backpressure_cycles + 1;
      end

      // Input stalls are judged per episode, the stalled cycles before one beat is
      // taken. An episode is a noise wait when STATUS showed the cell's update
      // pending during it, or when the beat is the first or second of the cell's
      // first run after its tlast.
      if (re_tvalid) offered <= offered + 1;
      if (re_tvalid && !re_tready) begin
        episode_length = episode_length + 1;
        if (status_pending[re_tuser[`KPD_CEQ_TU_CELL]]) episode_status = 1;
        if (cycle - last_ready_low <= BackpressureWindow) episode_backpressure = 1;
      end
      if (re_tvalid && re_tready) begin
        int cell_index;
        cell_index = re_tuser[`KPD_CEQ_TU_CELL];
        taken <= taken + 1;
        if (episode_length != 0) begin
          if (episode_backpressure) begin
            stall_backpressure <= stall_backpressure + episode_length;
          end else if (episode_status || beats_since_tlast[cell_index] < 2) begin
            stall_noise <= stall_noise + episode_length;
            noise_waits <= noise_waits + 1;
            if (beats_since_tlast[cell_index] == 1) noise_second_beat <= noise_second_beat + 1;
            if (!episode_status) noise_by_position <= noise_by_position + 1;
            if (episode_length > noise_wait_worst) noise_wait_worst = episode_length;
          end else begin
            stall_other <= stall_other + episode_length;
            if (other_episodes++ < 10)
              $display("tb_ceq_perf %s: tready low %0d cycles for no known cause before beat %0d of its run (tuser 0x%08x)",
                       case_name, episode_length, run_beat, re_tuser);
          end
        end
        episode_length = 0;
        episode_status = 0;
        episode_backpressure = 0;
        run_beat = (re_tuser[`KPD_CEQ_TU_RUN_END] || re_tlast) ? 0 : run_beat + 1;
        if (re_tlast) beats_since_tlast[cell_index] = 0;
        else if (beats_since_tlast[cell_index] < 2) beats_since_tlast[cell_index]++;
        if (re_tuser[`KPD_CEQ_TU_RUN_END] || re_tlast) begin
          if (runs_in < MaxRuns) run_end_cycle[runs_in] = cycle;
          runs_in++;
        end
      end

      // output: order and content, and the latency of each run's last beat
      if (llr_tvalid && !out_pending) begin
        out_pending = 1;
        if (expected.size() == 0) begin
          fail($sformatf("LLR beat past the %0d expected (tuser 0x%08x)", expected_total, llr_tuser));
        end else if (expected[0].run_last) begin
          int latency;
          if (runs_out >= runs_in) begin
            fail("last LLR beat of a run before the run's last input beat");
          end else begin
            latency = int'(cycle - run_end_cycle[runs_out]);
            latency_sum += latency;
            if (latency > latency_worst) begin
              latency_worst = latency;
              latency_worst_run = runs_out;
            end
          end
          runs_out++;
        end
      end
      if (llr_tvalid && llr_tready) begin
        out_pending = 0;
        out_beats++;
        if (expected.size() != 0) begin
          expected_beat_t e;
          e = expected.pop_front();
          if (llr_tuser != e.tuser || llr_tlast != e.tlast || (e.has_data && llr_tdata != e.tdata))
            fail($sformatf("LLR beat %0d: tuser 0x%08x tlast %0d data %024x, expected tuser 0x%08x tlast %0d data %s",
                           out_beats - 1, llr_tuser, llr_tlast, llr_tdata, e.tuser, e.tlast,
                           e.has_data ? $sformatf("%024x", e.tdata) : "(not checked)"));
        end
      end
    end
  end

  task automatic apb(input bit write, input logic [31:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output bit error);
    int waited = 0;
    bit done = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address[`KPD_CEQ_ADDR_W-1:0];
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    while (!done) begin
      #0.5;
      if (pready) begin
        done = 1;
        read_data = prdata;
        error = pslverr;
      end
      @(negedge clk);
      if (++waited > 1000) begin
        fail($sformatf("APB access to 0x%03x never completed", address));
        break;
      end
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Inputs change just after the falling edge and tready is sampled half a phase
  // later. The beat stays offered after it is taken so that the next one follows
  // in the next cycle.
  task automatic send_re(input logic [31:0] tuser, input bit tlast, input logic [`KPD_CEQ_RE_TDATA_W-1:0] tdata);
    int waited = 0;
    bit accepted = 0;
    re_tvalid = 1'b1;
    re_tuser = tuser[`KPD_CEQ_RE_TUSER_W-1:0];
    re_tlast = tlast;
    re_tdata = tdata;
    while (!accepted) begin
      #0.5;
      accepted = re_tready;
      @(negedge clk);
      if (!accepted && ++waited > BeatTimeout) begin
        $display("FAIL tb_ceq_perf %s: RE beat 0x%08x not taken for %0d cycles", case_name, tuser, BeatTimeout);
        $fatal(1, "stuck");
      end
    end
  endtask

  // STATUS read back to back while the stream runs, for the noise-update pending bits
  initial begin
    logic [31:0] status;
    bit error;
    forever begin
      @(negedge clk);
      while (poll_enable) begin
        apb_busy = 1;
        apb(0, `KPD_CEQ_REG_STATUS, 0, status, error);
        status_pending = status[7:4];
        apb_busy = 0;
      end
    end
  end

  function automatic string verdict(bit ok);
    return ok ? "PASS" : "FAIL";
  endfunction

  initial begin
    int fd;
    int code;
    string word;
    string text;
    string case_path;
    logic [31:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] read_data;
    logic [31:0] tuser;
    logic [`KPD_CEQ_RE_TDATA_W-1:0] tdata;
    int tlast;
    int run_last;
    int count;
    bit error;
    bit ended = 0;
    bit ok;
    longint drain_start;
    expected_beat_t e;

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "tb_ceq_perf needs +case=FILE");
    void'($value$plusargs("measure=%s", measure));
    void'($value$plusargs("watchdog=%d", watchdog));
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
      $display("FAIL tb_ceq_perf %s: cannot open the case file", case_path);
      $fatal(1, "no case file");
    end

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (!ended) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) begin
        fail("case file ends without 'end'");
        break;
      end
      if (word != "re") re_tvalid = 1'b0;
      if (word == "apb" || word == "idle") begin
        poll_enable = 0;
        while (apb_busy) @(negedge clk);
      end
      if (word == "re") poll_enable = 1;
      if (word == "case") begin
        code = $fscanf(fd, "%s", case_name);
      end else if (word == "values") begin
        code = $fscanf(fd, "%s", values);
      end else if (word == "expect") begin
        code = $fscanf(fd, "%h %d %d %s", tuser, tlast, run_last, text);
        e.tuser = tuser[`KPD_CEQ_LLR_TUSER_W-1:0];
        e.tlast = tlast[0];
        e.run_last = run_last != 0;
        e.has_data = text != "x";
        e.tdata = '0;
        if (e.has_data) begin
          code = $sscanf(text, "%h", tdata);
          e.tdata = tdata[`KPD_CEQ_LLR_TDATA_W-1:0];
        end
        expected.push_back(e);
        expected_total++;
      end else if (word == "apb") begin
        code = $fscanf(fd, "%s %h %h", text, address, data);
        mask = 32'hFFFFFFFF;
        if (text == "r") code = $fscanf(fd, "%h", mask);
        apb(text == "w", address, data, read_data, error);
        if (error) fail($sformatf("APB %s of 0x%03x answered with pslverr", text, address));
        if (text == "r" && (read_data & mask) != (data & mask))
          fail($sformatf("read of 0x%03x gave 0x%08x, expected 0x%08x", address, read_data, data));
      end else if (word == "idle") begin
        // the copies and scale recomputes of the setup come before the stream
        count = 0;
        do begin
          apb(0, `KPD_CEQ_REG_STATUS, 0, read_data, error);
          count++;
        end while (read_data[11:4] != 0 && count < 1000);
        if (read_data[11:4] != 0) fail("COMMIT or noise update still pending after the setup");
      end else if (word == "ready") begin
        code = $fscanf(fd, "%s", text);
        if (text == "random") begin
          code = $fscanf(fd, "%d", ready_low_percent);
          ready_random = 1;
        end else begin
          ready_random = 0;
        end
      end else if (word == "re") begin
        code = $fscanf(fd, "%h %d %h", tuser, tlast, tdata);
        if (code != 3) fail("malformed re line");
        send_re(tuser, tlast != 0, tdata);
      end else if (word == "gap") begin
        code = $fscanf(fd, "%d", count);
        repeat (count) @(negedge clk);
      end else if (word == "end") begin
        ended = 1;
      end else begin
        fail({"unknown case line '", word, "'"});
        break;
      end
    end
    re_tvalid = 1'b0;
    $fclose(fd);
    poll_enable = 0;

    // every expected beat out, and nothing more for a while
    ready_random = 0;
    drain_start = cycle;
    while (expected.size() != 0 && cycle - drain_start < 100000) @(negedge clk);
    repeat (500) @(negedge clk);
    if (expected.size() != 0)
      fail($sformatf("%0d of %0d expected LLR beats never came", expected.size(), expected_total));
    if (out_beats == 0) fail("no LLR beat at all");
    if (runs_out != runs_in) fail($sformatf("%0d runs in, %0d runs ended at the output", runs_in, runs_out));

    text = values == "model" ? "LLR values checked against the model" : "LLR values not checked, tuser and tlast only";
    $display("tb_ceq_perf %s: %0d cycles, %0d RE beats in %0d runs, %0d LLR beats of %0d expected, %s", case_name,
             cycle, taken, runs_in, out_beats, expected_total, text);
    $display("tb_ceq_perf %s: stalled input cycles: %0d backpressure (%0d cycles of tready low applied), %0d noise wait, %0d other",
             case_name, stall_backpressure, backpressure_cycles, stall_noise, stall_other);
    $display("tb_ceq_perf %s: %0d noise waits, %0d of them on the second beat of the run, %0d seen by position only",
             case_name, noise_waits, noise_second_beat, noise_by_position);
    if (measure == "throughput") begin
      ok = stall_other == 0;
      $display("perf-ceq-throughput: stalls other than backpressure and noise wait %0d, target 0: %s", stall_other,
               verdict(ok));
      if (!ok) errors++;
      ok = noise_wait_worst <= Target;
      $display("perf-ceq-throughput: worst noise wait %0d cycles per symbol of a cell (%0d waits), target <= %0d: %s",
               noise_wait_worst, noise_waits, Target, verdict(ok));
      if (!ok) errors++;
    end else if (measure == "latency" || measure == "load") begin
      ok = latency_worst <= Target;
      $display("perf-ceq-%s: worst latency %0d cycles (run %0d), mean %0.1f over %0d runs, target <= %0d: %s",
               measure, latency_worst, latency_worst_run, runs_out ? real'(latency_sum) / runs_out : 0.0, runs_out,
               Target, verdict(ok));
      if (!ok) errors++;
      if (measure == "load") begin
        ok = stall_other == 0 && stall_backpressure == 0 && noise_wait_worst <= Target;
        $display("perf-ceq-load: tready low %0d cycles other than noise wait, worst noise wait %0d, target 0 and <= %0d: %s",
                 stall_other + stall_backpressure, noise_wait_worst, Target, verdict(ok));
        if (!ok) errors++;
      end
    end else begin
      fail({"unknown +measure=", measure});
    end

    if (errors == 0) begin
      $display("PASS tb_ceq_perf %s", case_name);
      $finish;
    end else begin
      $display("FAIL tb_ceq_perf %s: %0d errors", case_name, errors);
      $fatal(1, "tb_ceq_perf failed");
    end
  end

endmodule
