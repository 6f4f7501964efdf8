// Unit testbench of kpd_ldpc_job against the vectors of gen_job_vectors.py
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_job;

  localparam DESC_W = `KPD_LDPC_DESC_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam JOBS = `KPD_LDPC_JOBS;
  localparam RXC_W = `KPD_LDPC_RXC_W;
  localparam HQC_W = `KPD_LDPC_HQC_W;
  localparam OUTC_W = `KPD_LDPC_OUTC_W;
  localparam MAX_JOBS = 4096;
  localparam MAX_CMDS = 65536;
  localparam RX_QUEUE = 4;
  localparam STALL_LIMIT = 4000;
  localparam IDLE_LIMIT = 50000;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  job_valid;
  wire                   job_ready;
  logic [    DESC_W-1:0] job_desc;
  logic [      JOBS-1:0] queue_valid;
  logic [JOBS*TAG_W-1:0] queue_tags;
  logic                  pkt_valid;
  logic [     TAG_W-1:0] pkt_tag;
  wire                   rxc_valid;
  logic                  rxc_ready;
  wire  [     RXC_W-1:0] rxc_data;
  wire                   hqc_valid;
  logic                  hqc_ready;
  wire  [     HQC_W-1:0] hqc_data;
  wire                   outc_valid;
  wire                   outc_ready;
  wire  [    OUTC_W-1:0] outc_data;

  always #5 clk = ~clk;

  kpd_ldpc_job dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_desc   (job_desc),
      .queue_valid(queue_valid),
      .queue_tags (queue_tags),
      .pkt_valid  (pkt_valid),
      .pkt_tag    (pkt_tag),
      .rxc_valid  (rxc_valid),
      .rxc_ready  (rxc_ready),
      .rxc_data   (rxc_data),
      .hqc_valid  (hqc_valid),
      .hqc_ready  (hqc_ready),
      .hqc_data   (hqc_data),
      .outc_valid (outc_valid),
      .outc_ready (outc_ready),
      .outc_data  (outc_data)
  );

  // ---------------------------------------------------------------------
  // bookkeeping
  // ---------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string first_error;

  bit verbose;

  function automatic void fail(string msg);
    if (verbose && errors < 40) $display("%t %s", $time, msg);
    if (errors == 0) first_error = msg;
    errors++;
  endfunction

  task automatic finish_test(string name);
    if (errors == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      failed++;
    end
    errors = 0;
  endtask

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // vectors
  // ---------------------------------------------------------------------
  logic [DESC_W-1:0] desc_mem     [MAX_JOBS];
  bit                present_mem  [MAX_JOBS];
  bit                stall_mem    [MAX_JOBS];
  int                job_count;
  int                packet_job   [MAX_JOBS];
  int                packet_count;

  logic [ RXC_W-1:0] rx_exp       [MAX_CMDS];
  int                rx_job       [MAX_CMDS];
  int                rx_total;
  logic [ HQC_W-1:0] hq_exp       [MAX_CMDS];
  int                hq_job       [MAX_CMDS];
  int                hq_total;
  logic [OUTC_W-1:0] out_exp      [MAX_CMDS];
  int                out_job      [MAX_CMDS];
  int                out_total;
  int                rx_last_of   [MAX_JOBS];

  task automatic load_vectors(string dir);
    int fd;
    int count;
    int index;
    int present;
    int stall;
    logic [DESC_W-1:0] desc;
    logic [RXC_W-1:0] rx_word;
    logic [HQC_W-1:0] hq_word;
    logic [OUTC_W-1:0] out_word;

    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", dir);
    void'($fscanf(fd, "%d\n", job_count));
    packet_count = 0;
    for (int j = 0; j < job_count; j++) begin
      if ($fscanf(fd, "%h %d %d\n", desc, present, stall) != 3) $fatal(1, "bad job line %0d", j);
      desc_mem[j] = desc;
      present_mem[j] = present != 0;
      stall_mem[j] = stall != 0;
      rx_last_of[j] = -1;
      if (present != 0) begin
        packet_job[packet_count] = j;
        packet_count++;
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/rx.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open rx.txt");
    void'($fscanf(fd, "%d\n", count));
    rx_total = count;
    for (int k = 0; k < count; k++) begin
      if ($fscanf(fd, "%d %h\n", index, rx_word) != 2) $fatal(1, "bad rx line %0d", k);
      rx_job[k] = index;
      rx_exp[k] = rx_word;
      rx_last_of[index] = k;
    end
    $fclose(fd);

    fd = $fopen({dir, "/hq.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open hq.txt");
    void'($fscanf(fd, "%d\n", count));
    hq_total = count;
    for (int k = 0; k < count; k++) begin
      if ($fscanf(fd, "%d %h\n", index, hq_word) != 2) $fatal(1, "bad hq line %0d", k);
      hq_job[k] = index;
      hq_exp[k] = hq_word;
    end
    $fclose(fd);

    fd = $fopen({dir, "/out.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open out.txt");
    void'($fscanf(fd, "%d\n", count));
    out_total = count;
    for (int k = 0; k < count; k++) begin
      if ($fscanf(fd, "%d %h\n", index, out_word) != 2) $fatal(1, "bad out line %0d", k);
      out_job[k] = index;
      out_exp[k] = out_word;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------
  // field-by-field compares
  // ---------------------------------------------------------------------
  function automatic void field(string unit, int job, int cmd, string name, longint got,
                                longint exp);
    if (got != exp) begin
      fail($sformatf(
           "%s command %0d of job %0d: %s is 0x%0h, expected 0x%0h", unit, cmd, job, name, got, exp
           ));
    end
  endfunction

  function automatic void compare_rx(int k, logic [RXC_W-1:0] got);
    logic [RXC_W-1:0] exp = rx_exp[k];
    logic [`KPD_LDPC_CBP_W-1:0] got_p = got[`KPD_LDPC_RXC_CBP];
    logic [`KPD_LDPC_CBP_W-1:0] exp_p = exp[`KPD_LDPC_RXC_CBP];
    logic [119:0] got_s = got[`KPD_LDPC_RXC_STARTS];
    logic [119:0] exp_s = exp[`KPD_LDPC_RXC_STARTS];
    int j = rx_job[k];
    field("rx", j, k, "KIND", got[`KPD_LDPC_RXC_KIND], exp[`KPD_LDPC_RXC_KIND]);
    field("rx", j, k, "TAG", got[`KPD_LDPC_RXC_TAG], exp[`KPD_LDPC_RXC_TAG]);
    field("rx", j, k, "FIRST", got[`KPD_LDPC_RXC_FIRST], exp[`KPD_LDPC_RXC_FIRST]);
    field("rx", j, k, "LAST", got[`KPD_LDPC_RXC_LAST], exp[`KPD_LDPC_RXC_LAST]);
    field("rx", j, k, "E", got[`KPD_LDPC_RXC_E], exp[`KPD_LDPC_RXC_E]);
    field("rx", j, k, "QM", got[`KPD_LDPC_RXC_QM], exp[`KPD_LDPC_RXC_QM]);
    field("rx", j, k, "E_STREAM", got[`KPD_LDPC_RXC_E_STREAM], exp[`KPD_LDPC_RXC_E_STREAM]);
    for (int i = 0; i < 8; i++) begin
      field("rx", j, k, $sformatf("STARTS[%0d]", i), got_s[15*i+:15], exp_s[15*i+:15]);
    end
    field("rx", j, k, "OLD_LEN", got[`KPD_LDPC_RXC_OLD_LEN], exp[`KPD_LDPC_RXC_OLD_LEN]);
    field("rx", j, k, "WRITE_BACK", got[`KPD_LDPC_RXC_WRITE_BACK], exp[`KPD_LDPC_RXC_WRITE_BACK]);
    field("rx", j, k, "BG", got_p[`KPD_LDPC_P_BG], exp_p[`KPD_LDPC_P_BG]);
    field("rx", j, k, "ZC", got_p[`KPD_LDPC_P_ZC], exp_p[`KPD_LDPC_P_ZC]);
    field("rx", j, k, "ILS", got_p[`KPD_LDPC_P_ILS], exp_p[`KPD_LDPC_P_ILS]);
    field("rx", j, k, "KPRIME", got_p[`KPD_LDPC_P_KPRIME], exp_p[`KPD_LDPC_P_KPRIME]);
    field("rx", j, k, "FILLER", got_p[`KPD_LDPC_P_FILLER], exp_p[`KPD_LDPC_P_FILLER]);
    field("rx", j, k, "NCBC", got_p[`KPD_LDPC_P_NCBC], exp_p[`KPD_LDPC_P_NCBC]);
    field("rx", j, k, "COMB_LEN", got_p[`KPD_LDPC_P_COMB_LEN], exp_p[`KPD_LDPC_P_COMB_LEN]);
    field("rx", j, k, "ROWS", got_p[`KPD_LDPC_P_ROWS], exp_p[`KPD_LDPC_P_ROWS]);
    field("rx", j, k, "MAX_ITER", got_p[`KPD_LDPC_P_MAX_ITER], exp_p[`KPD_LDPC_P_MAX_ITER]);
    field("rx", j, k, "ET", got_p[`KPD_LDPC_P_ET], exp_p[`KPD_LDPC_P_ET]);
    field("rx", j, k, "SEQ", got_p[`KPD_LDPC_P_SEQ], exp_p[`KPD_LDPC_P_SEQ]);
    if (got != exp) fail($sformatf("rx command %0d of job %0d differs outside the fields", k, j));
  endfunction

  function automatic void compare_hq(int k, logic [HQC_W-1:0] got);
    logic [HQC_W-1:0] exp = hq_exp[k];
    int j = hq_job[k];
    field("harq", j, k, "ADDR", got[`KPD_LDPC_HQC_ADDR], exp[`KPD_LDPC_HQC_ADDR]);
    field("harq", j, k, "RD_LEN", got[`KPD_LDPC_HQC_RD_LEN], exp[`KPD_LDPC_HQC_RD_LEN]);
    field("harq", j, k, "WR_LEN", got[`KPD_LDPC_HQC_WR_LEN], exp[`KPD_LDPC_HQC_WR_LEN]);
    field("harq", j, k, "FIRST", got[`KPD_LDPC_HQC_FIRST], exp[`KPD_LDPC_HQC_FIRST]);
    field("harq", j, k, "LAST", got[`KPD_LDPC_HQC_LAST], exp[`KPD_LDPC_HQC_LAST]);
    field("harq", j, k, "JOB_WORDS", got[`KPD_LDPC_HQC_JOB_WORDS], exp[`KPD_LDPC_HQC_JOB_WORDS]);
    field("harq", j, k, "CACHE", got[`KPD_LDPC_HQC_CACHE], exp[`KPD_LDPC_HQC_CACHE]);
    field("harq", j, k, "PROT", got[`KPD_LDPC_HQC_PROT], exp[`KPD_LDPC_HQC_PROT]);
    if (got != exp) fail($sformatf("harq command %0d of job %0d differs outside the fields", k, j));
  endfunction

  function automatic void compare_out(int k, logic [OUTC_W-1:0] got);
    logic [OUTC_W-1:0] exp = out_exp[k];
    int j = out_job[k];
    field("out", j, k, "KIND", got[`KPD_LDPC_OUTC_KIND], exp[`KPD_LDPC_OUTC_KIND]);
    field("out", j, k, "TAG", got[`KPD_LDPC_OUTC_TAG], exp[`KPD_LDPC_OUTC_TAG]);
    field("out", j, k, "FIRST", got[`KPD_LDPC_OUTC_FIRST], exp[`KPD_LDPC_OUTC_FIRST]);
    field("out", j, k, "LAST", got[`KPD_LDPC_OUTC_LAST], exp[`KPD_LDPC_OUTC_LAST]);
    field("out", j, k, "SEQ", got[`KPD_LDPC_OUTC_SEQ], exp[`KPD_LDPC_OUTC_SEQ]);
    field("out", j, k, "KPRIME", got[`KPD_LDPC_OUTC_KPRIME], exp[`KPD_LDPC_OUTC_KPRIME]);
    field("out", j, k, "CBS", got[`KPD_LDPC_OUTC_CBS], exp[`KPD_LDPC_OUTC_CBS]);
    field("out", j, k, "TBS", got[`KPD_LDPC_OUTC_TBS], exp[`KPD_LDPC_OUTC_TBS]);
    field("out", j, k, "CRC24A", got[`KPD_LDPC_OUTC_CRC24A], exp[`KPD_LDPC_OUTC_CRC24A]);
    field("out", j, k, "STORED_LEN", got[`KPD_LDPC_OUTC_STORED_LEN],
          exp[`KPD_LDPC_OUTC_STORED_LEN]);
    if (got != exp) fail($sformatf("out command %0d of job %0d differs outside the fields", k, j));
  endfunction

  // ---------------------------------------------------------------------
  // job FIFO model
  // ---------------------------------------------------------------------
  int fifo       [JOBS];
  int fifo_level;
  int pushed;
  int popped;
  bit enable;
  int push_rate;
  int push_hold;
  int pushed_hist[   3];
  int late_wait;
  int late_timer;
  bit push_open;

  always_comb begin
    job_valid = rst_n && enable && fifo_level > 0;
    job_desc  = fifo_level > 0 ? desc_mem[fifo[0]] : '0;
    for (int i = 0; i < JOBS; i++) begin
      queue_valid[i] = i < fifo_level;
      queue_tags[TAG_W*i+:TAG_W] = i < fifo_level ? desc_mem[fifo[i]][`KPD_LDPC_D_TAG] : '0;
    end
  end

  // ---------------------------------------------------------------------
  // rx model: one packet bound at a time, a short command queue
  // ---------------------------------------------------------------------
  int front;
  bit bound;
  bit closing;
  int close_wait;
  int rx_queue;
  int rx_rate;
  int hq_rate;
  int out_rate;

  always_comb begin
    pkt_valid = rst_n && !bound && rx_queue == 0 && front < packet_count;
    pkt_tag   = front < packet_count ? desc_mem[packet_job[front]][`KPD_LDPC_D_TAG] : '0;
  end

  // ---------------------------------------------------------------------
  // checking
  // ---------------------------------------------------------------------
  int rx_seen;
  int hq_seen;
  int out_seen;
  int idle_cycles;
  int cycle;
  int pairing_errors;
  int unknown_waits;
  int stall_errors;
  int stall_windows;
  int stall_pops;
  bit stalling;
  int stall_job;
  int stall_cycles;
  bit outc_valid_q;
  bit running;

  bit out_ready_random;
  wire [1:0] out_kind = outc_data[`KPD_LDPC_OUTC_KIND];
  wire hold_out = stalling || (outc_valid && outc_data[`KPD_LDPC_OUTC_FIRST] &&
                               out_seen < out_total && stall_mem[out_job[out_seen]] &&
                               out_job[out_seen] != stall_job);

  assign outc_ready = out_ready_random && !hold_out;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      fifo_level <= 0;
      pushed <= 0;
      popped <= 0;
      late_wait <= 0;
      late_timer <= 0;
      front <= 0;
      bound <= 1'b0;
      closing <= 1'b0;
      close_wait <= 0;
      rx_queue <= 0;
      rx_seen <= 0;
      hq_seen <= 0;
      out_seen <= 0;
      idle_cycles <= 0;
      stalling <= 1'b0;
      outc_valid_q <= 1'b0;
      rxc_ready <= 1'b0;
      hqc_ready <= 1'b0;
      out_ready_random <= 1'b0;
      for (int i = 0; i < 3; i++) pushed_hist[i] <= 0;
    end else begin
      automatic int level = fifo_level;
      automatic int queue = rx_queue;
      automatic bit progress = 1'b0;
      cycle <= cycle + 1;

      // FIFO pop, then push; a full FIFO is judged before the pop
      if (job_valid && job_ready) begin
        for (int i = 0; i < JOBS - 1; i++) fifo[i] <= fifo[i+1];
        level--;
        popped <= popped + 1;
        progress = 1'b1;
      end
      // Half of the jobs after one whose packet is missing are held back until
      // the job unit has waited a while on their packet, which it cannot yet
      // place. The other half come early and are often popped before the
      // missing job is closed.
      if (pushed > 0 && pushed < job_count && !present_mem[pushed-1] && popped == pushed &&
          dut.state_reg == 2'd1) begin
        late_wait <= late_wait + 1;
      end else if (pushed < job_count && (pushed == 0 || present_mem[pushed-1])) begin
        late_wait <= 0;
      end
      push_open = pushed == 0 || present_mem[pushed-1] || pushed % 2 == 1 || late_wait > 60 ||
          late_timer > 3000;
      if (pushed < job_count && fifo_level < JOBS && push_hold == 0 && push_open && chance(
              push_rate
          )) begin
        fifo[level] <= pushed;
        level++;
        pushed <= pushed + 1;
        late_wait <= 0;
        late_timer <= 0;
      end else if (pushed < job_count && pushed > 0 && !present_mem[pushed-1]) begin
        late_timer <= late_timer + 1;
      end
      fifo_level <= level;
      pushed_hist[0] <= pushed;
      pushed_hist[1] <= pushed_hist[0];
      pushed_hist[2] <= pushed_hist[1];
      if (push_hold > 0) push_hold <= push_hold - 1;
      else if (chance(1)) push_hold <= rnd() % 300;
      if (chance(2)) enable <= !enable || chance(80);

      // rx commands
      if (rxc_valid && rxc_ready) begin
        progress = 1'b1;
        if (rx_seen >= rx_total) begin
          fail($sformatf("rx command beyond the %0d expected", rx_total));
          pairing_errors++;
        end else begin
          compare_rx(rx_seen, rxc_data);
          if (rxc_data[`KPD_LDPC_RXC_FIRST]) begin
            if (bound || rx_queue != 0 || front >= packet_count ||
                packet_job[front] != rx_job[rx_seen]) begin
              fail($sformatf(
                   "rx got job %0d's first command without its packet at the front", rx_job[rx_seen]
                   ));
              pairing_errors++;
            end
            bound <= 1'b1;
          end
          if (rxc_data[`KPD_LDPC_RXC_LAST]) closing <= 1'b1;
        end
        rx_seen <= rx_seen + 1;
        queue++;
      end
      if (queue > 0 && chance(40)) queue--;
      rx_queue <= queue;
      if (closing && queue == 0 && !(rxc_valid && rxc_ready)) begin
        if (close_wait == 0) begin
          close_wait <= 1 + rnd() % 20;
        end else if (close_wait == 1) begin
          bound <= 1'b0;
          closing <= 1'b0;
          close_wait <= 0;
          front <= front + 1;
        end else begin
          close_wait <= close_wait - 1;
        end
      end

      // harq commands
      if (hqc_valid && hqc_ready) begin
        progress = 1'b1;
        if (hq_seen >= hq_total) fail("harq command beyond the expected ones");
        else compare_hq(hq_seen, hqc_data);
        hq_seen <= hq_seen + 1;
      end

      // out commands; a missing job needs a later job's packet at the front
      outc_valid_q <= outc_valid && !(outc_ready);
      if (outc_valid && !outc_valid_q && out_kind == `KPD_LDPC_OUT_MISSING) begin
        if (!pkt_valid || packet_job[front] <= out_job[out_seen] ||
            packet_job[front] >= pushed_hist[1]) begin
          fail($sformatf(
               "job %0d closed as missing without a pushed later packet at the front",
               out_job[out_seen]
               ));
          pairing_errors++;
        end
      end
      if (outc_valid && outc_ready) begin
        progress = 1'b1;
        if (out_seen >= out_total) fail("out command beyond the expected ones");
        else compare_out(out_seen, outc_data);
        out_seen <= out_seen + 1;
      end

      // Out is held while rx takes every command of a marked job, to show
      // that one destination's queue does not hold back another.
      if (!stalling && outc_valid && out_seen < out_total && outc_data[`KPD_LDPC_OUTC_FIRST] &&
          stall_mem[out_job[out_seen]] && out_job[out_seen] != stall_job) begin
        stalling <= 1'b1;
        stall_job <= out_job[out_seen];
        stall_cycles <= 0;
        stall_windows <= stall_windows + 1;
      end
      if (stalling) begin
        stall_cycles <= stall_cycles + 1;
        if (rx_seen > rx_last_of[stall_job]) begin
          stalling <= 1'b0;
          if (popped > stall_job + 1) stall_pops <= stall_pops + 1;
        end else if (stall_cycles > STALL_LIMIT) begin
          fail($sformatf("rx did not get job %0d's commands while out was held", stall_job));
          stall_errors++;
          stalling <= 1'b0;
        end
      end

      rxc_ready <= queue < RX_QUEUE && chance(rx_rate);
      hqc_ready <= chance(hq_rate);
      out_ready_random <= chance(out_rate);
      if (chance(1)) rx_rate <= 20 + rnd() % 81;
      if (chance(1)) hq_rate <= 5 + rnd() % 96;
      if (chance(1)) out_rate <= 5 + rnd() % 96;

      // the job waits while the front packet belongs to a job not yet pushed
      if (pkt_valid && packet_job[front] >= pushed && dut.state_reg == 2'd1) begin
        unknown_waits <= unknown_waits + 1;
      end

      idle_cycles <= progress ? 0 : idle_cycles + 1;
    end
  end

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  task automatic t_reset();
    rst_n   = 1'b0;
    running = 1'b0;
    repeat (5) begin
      @(posedge clk);
      #1;
      if (job_ready || rxc_valid || hqc_valid || outc_valid) fail("port active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    finish_test("ldpc_job_reset");
  endtask

  task automatic t_run(string dir);
    int pairing_before;
    load_vectors(dir);
    push_rate = 30;
    push_hold = 0;
    enable = 1'b1;
    rx_rate = 70;
    hq_rate = 70;
    out_rate = 70;
    stall_job = -1;
    stall_windows = 0;
    stall_pops = 0;
    stall_errors = 0;
    pairing_errors = 0;
    unknown_waits = 0;
    cycle = 0;
    @(negedge clk);
    running = 1'b1;
    while ((rx_seen < rx_total || hq_seen < hq_total || out_seen < out_total) &&
           idle_cycles < IDLE_LIMIT) begin
      @(posedge clk);
    end
    if (idle_cycles >= IDLE_LIMIT) begin
      fail($sformatf(
           "watchdog: no progress for %0d cycles (rx %0d/%0d, harq %0d/%0d, out %0d/%0d)",
           IDLE_LIMIT,
           rx_seen,
           rx_total,
           hq_seen,
           hq_total,
           out_seen,
           out_total
           ));
    end
    repeat (400) begin
      @(posedge clk);
      #1;
      if (rxc_valid || hqc_valid || outc_valid) begin
        fail("command offered after the last expected one");
        break;
      end
    end
    if (popped != job_count) fail($sformatf("%0d of %0d jobs popped", popped, job_count));
    $display("%s: %0d jobs, %0d rx, %0d harq, %0d out commands in %0d cycles", dir, job_count,
             rx_seen, hq_seen, out_seen, cycle);
    finish_test("ldpc_job_commands");

    if (pairing_errors != 0) fail($sformatf("%0d pairing errors", pairing_errors));
    if (unknown_waits == 0) fail("no job waited on a packet of a job not yet pushed");
    $display("%0d cycles of waiting on an unknown tag", unknown_waits);
    finish_test("ldpc_job_pairing");

    if (stall_windows == 0) fail("no job held out's commands");
    if (stall_errors != 0) fail($sformatf("%0d held windows without rx progress", stall_errors));
    if (stall_pops == 0) fail("no later job was popped while a job's commands were held");
    $display("%0d windows with out held, %0d with the next job popped", stall_windows, stall_pops);
    finish_test("ldpc_job_independent");
    running = 1'b0;
    @(negedge clk);
  endtask

  initial begin
    int seed;
    string dir;
    seed = 1;
    dir  = "vectors";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("vectors=%s", dir));
    verbose   = $test$plusargs("verbose");
    rng_state = 32'h2545_F491 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    running = 1'b0;
    enable  = 1'b1;
    t_reset();
    t_run(dir);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ldpc_job unit tests failed");
    $finish;
  end

endmodule
