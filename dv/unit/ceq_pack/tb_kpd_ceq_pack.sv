// Unit testbench of kpd_ceq_pack with its own packing reference and credit counter
`include "kpd_ceq_defs.vh"

module tb_kpd_ceq_pack;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n;
  logic        eq_valid;
  logic        eq_marker;
  logic        eq_zero_valid;
  logic [ 1:0] eq_cell;
  logic [ 6:0] eq_slot;
  logic [ 3:0] eq_symbol;
  logic [ 8:0] eq_prb;
  logic [ 1:0] eq_group;
  logic        eq_run_end;
  logic        eq_adjacent;
  logic        eq_tlast;
  logic [ 1:0] eq_credit;
  logic [35:0] eq_llr;
  wire         tvalid;
  logic        tready;
  wire  [95:0] tdata;
  wire  [29:0] tuser;
  wire         tlast;
  wire  [ 7:0] credit_return;

  always #5 clk = ~clk;

  // A hang ends the run here rather than at the wall-clock limit.
  localparam int WATCHDOG_CYCLES = 2000000;
  int unsigned watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > WATCHDOG_CYCLES) $fatal(1, "no progress for %0d cycles", WATCHDOG_CYCLES);
  end

  kpd_ceq_pack dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .eq_valid         (eq_valid),
      .eq_marker        (eq_marker),
      .eq_zero_valid    (eq_zero_valid),
      .eq_cell          (eq_cell),
      .eq_slot          (eq_slot),
      .eq_symbol        (eq_symbol),
      .eq_prb           (eq_prb),
      .eq_group         (eq_group),
      .eq_run_end       (eq_run_end),
      .eq_adjacent      (eq_adjacent),
      .eq_tlast         (eq_tlast),
      .eq_credit        (eq_credit),
      .eq_llr           (eq_llr),
      .m_axis_llr_tvalid(tvalid),
      .m_axis_llr_tready(tready),
      .m_axis_llr_tdata (tdata),
      .m_axis_llr_tuser (tuser),
      .m_axis_llr_tlast (tlast),
      .credit_return    (credit_return)
  );

  // ---------------------------------------------------------------------
  // bookkeeping
  // ---------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string first_error;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
  endfunction

  function automatic void check(bit cond, string msg);
    if (!cond) fail(msg);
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

  // xorshift, so both simulators see the same stimulus for a seed
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int limit);
    return int'(rnd() % limit);
  endfunction

  // ---------------------------------------------------------------------
  // tokens and the packing reference, written from the Packing section
  // ---------------------------------------------------------------------
  typedef struct {
    bit        marker;
    bit        zero_valid;
    bit [1:0]  cell_id;
    bit [6:0]  slot;
    bit [3:0]  symbol;
    bit [8:0]  prb;
    bit [1:0]  group;
    bit        run_end;
    bit        adjacent;
    bit        tlast;
    bit [1:0]  credit;
    bit [35:0] llr;
    int        seq;
  } token_t;

  typedef struct {
    bit [95:0] data;
    bit [29:0] user;
    bit        last;
    int        seq;
  } beat_t;

  token_t pending[$];
  token_t inflight[$];
  longint inflight_due[$];
  beat_t  expected[$];
  longint deliver_cycle[int];

  int     token_seq = 0;
  int     beats_of_token[int];
  int     credit_count = 128;
  int     beats_expected_total = 0;

  function automatic bit [29:0] make_user(bit [1:0] cell_id, bit [6:0] slot, bit [3:0] symbol,
                                          int prb, int re, int nre);
    bit [29:0] user = '0;
    user[`KPD_CEQ_LU_CELL] = cell_id;
    user[`KPD_CEQ_LU_SLOT] = slot;
    user[`KPD_CEQ_LU_SYM] = symbol;
    user[`KPD_CEQ_LU_REG] = 9'(prb);
    user[`KPD_CEQ_LU_RE] = 4'(re);
    user[`KPD_CEQ_LU_NRE] = 4'(nre);
    return user;
  endfunction

  // two LLRs of one RE, each in -31 to 31
  function automatic bit [11:0] random_re();
    bit [5:0] even = 6'(below(63) - 31);
    bit [5:0] odd = 6'(below(63) - 31);
    return {odd, even};
  endfunction

  // A run's tokens, and its beats packed the way the document describes:
  // payload REs in PRB order, a beat sent at eight REs, or after the last RE
  // of a PRB that is the run's last or whose successor is not the next PRB.
  function automatic void add_run(bit [1:0] cell_id, bit [6:0] slot, bit [3:0] symbol, int prbs[$],
                                  bit close);
    bit [11:0] re_llr[$];
    int re_prb[$];
    int re_index[$];
    int re_seq[$];
    int last = prbs.size() - 1;
    beat_t beat;
    int count;

    for (int i = 0; i <= last; i++) begin
      for (int g = 0; g < 3; g++) begin
        token_t t;
        t.marker = 1'b0;
        t.zero_valid = 1'b0;
        t.cell_id = cell_id;
        t.slot = slot;
        t.symbol = symbol;
        t.prb = 9'(prbs[i]);
        t.group = 2'(g);
        t.run_end = (i == last) && (g == 2);
        t.adjacent = (g == 2) && (i < last) && (prbs[i+1] == prbs[i] + 1);
        t.tlast = close && t.run_end;
        t.credit = t.tlast ? 2'd2 : 2'd1;
        t.seq = token_seq++;
        for (int r = 0; r < 3; r++) begin
          bit [11:0] pair = random_re();
          t.llr[12*r+:12] = pair;
          re_llr.push_back(pair);
          re_prb.push_back(prbs[i]);
          re_index.push_back(3 * g + r);
          re_seq.push_back(t.seq);
        end
        pending.push_back(t);
      end
    end

    count = 0;
    for (int k = 0; k < re_llr.size(); k++) begin
      bit last_re = (k == re_llr.size() - 1);
      bit prb_done;
      if (count == 0) begin
        beat = '{default: '0};
        beat.user = make_user(cell_id, slot, symbol, re_prb[k], re_index[k], 0);
      end
      beat.data[12*count+:12] = re_llr[k];
      count++;
      prb_done = (re_index[k] == 8) && (last_re || re_prb[k+1] != re_prb[k] + 1);
      if (count == 8 || prb_done) begin
        beat.user[`KPD_CEQ_LU_NRE] = 4'(count);
        beat.last = close && last_re;
        beat.seq = re_seq[k];
        beats_of_token[beat.seq] = beats_of_token.exists(beat.seq) ? beats_of_token[beat.seq] + 1 : 1;
        expected.push_back(beat);
        beats_expected_total++;
        count = 0;
      end
    end
  endfunction

  // a close marker, with the zero REG of the Symbol close rule when it has a PRB
  function automatic void add_marker(bit [1:0] cell_id, bit [6:0] slot, bit [3:0] symbol,
                                     bit zero_valid, int prb);
    token_t t = '{default: '0};
    beat_t beat;
    t.marker = 1'b1;
    t.zero_valid = zero_valid;
    t.cell_id = cell_id;
    t.slot = slot;
    t.symbol = symbol;
    t.prb = 9'(prb);
    t.credit = 2'd2;
    t.seq = token_seq++;
    pending.push_back(t);
    if (zero_valid) begin
      beat = '{default: '0};
      beat.user = make_user(cell_id, slot, symbol, prb, 0, 8);
      beat.seq = t.seq;
      beats_of_token[t.seq] = 2;
      expected.push_back(beat);
      beat.user = make_user(cell_id, slot, symbol, prb, 8, 1);
      beat.last = 1'b1;
      expected.push_back(beat);
      beats_expected_total += 2;
    end
  endfunction

  // random PRB set: ascending, with gaps of bitmap holes and left-out PRBs
  function automatic void random_prbs(int max_count, int gap_percent, output int prbs[$]);
    int count = 1 + below(max_count);
    int p = below(275);
    prbs.delete();
    for (int i = 0; i < count && p <= 274; i++) begin
      prbs.push_back(p);
      p += (below(100) < gap_percent) ? 2 + below(12) : 1;
    end
  endfunction

  function automatic void random_stream(int items, int marker_percent, int max_prbs,
                                        int gap_percent, int close_percent);
    int prbs[$];
    for (int i = 0; i < items; i++) begin
      bit [1:0] cell_id = 2'(below(4));
      bit [6:0] slot = 7'(below(80));
      bit [3:0] symbol = 4'(below(14));
      if (below(100) < marker_percent) begin
        add_marker(cell_id, slot, symbol, below(100) < 80, below(275));
      end else begin
        random_prbs(max_prbs, gap_percent, prbs);
        add_run(cell_id, slot, symbol, prbs, below(100) < close_percent);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // input side as kpd_ceq_in would drive it, and the output monitor
  // ---------------------------------------------------------------------
  localparam int READY_ALWAYS = 0;
  localparam int READY_HALF = 1;
  localparam int READY_MOSTLY = 2;
  localparam int READY_BURSTS = 3;
  localparam int READY_NEVER = 4;

  longint cycle = 0;
  int     delay = 0;
  int     issue_rate = 100;
  int     ready_mode = READY_ALWAYS;
  bit     hold_issue = 1'b0;
  int     burst_left = 0;
  bit     burst_ready = 1'b1;
  int     credit_waits = 0;
  int     handshakes = 0;
  int     max_latency = 0;
  longint last_progress = 0;
  int     beats_inside = 0;
  bit     count_bubbles = 1'b0;
  int     bubbles = 0;
  int     window_cycles = 0;
  int     window_beats = 0;

  function automatic void clear_inputs();
    eq_valid      = 1'b0;
    eq_marker     = 1'b0;
    eq_zero_valid = 1'b0;
    eq_cell       = '0;
    eq_slot       = '0;
    eq_symbol     = '0;
    eq_prb        = '0;
    eq_group      = '0;
    eq_run_end    = 1'b0;
    eq_adjacent   = 1'b0;
    eq_tlast      = 1'b0;
    eq_credit     = '0;
    eq_llr        = '0;
  endfunction

  function automatic void drive(token_t t);
    eq_valid      = 1'b1;
    eq_marker     = t.marker;
    eq_zero_valid = t.zero_valid;
    eq_cell       = t.cell_id;
    eq_slot       = t.slot;
    eq_symbol     = t.symbol;
    eq_prb        = t.prb;
    eq_group      = t.group;
    eq_run_end    = t.run_end;
    eq_adjacent   = t.adjacent;
    eq_tlast      = t.tlast;
    eq_credit     = t.credit;
    eq_llr        = t.llr;
  endfunction

  function automatic bit next_ready();
    case (ready_mode)
      READY_ALWAYS: return 1'b1;
      READY_HALF: return below(2) == 0;
      READY_MOSTLY: return below(10) != 0;
      READY_BURSTS: begin
        if (burst_left == 0) begin
          burst_ready = ~burst_ready;
          burst_left  = burst_ready ? 5 + below(200) : 5 + below(300);
        end
        burst_left--;
        return burst_ready;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Everything happens at the falling edge: the credits returned in the
  // cycle that ends are counted, the inputs of the next cycle are set, and a
  // beat that the next rising edge takes is checked.
  always @(negedge clk) begin
    beat_t  want;
    token_t t;
    cycle++;
    if (!rst_n) begin
      clear_inputs();
      tready = 1'b0;
    end else begin
      credit_count += int'(credit_return);
      if (credit_count > 128) fail($sformatf("credit counter at %0d", credit_count));

      tready = next_ready();

      if (!hold_issue && pending.size() != 0 && below(100) < issue_rate) begin
        if (credit_count >= 2) begin
          t = pending.pop_front();
          if (credit_count < int'(t.credit)) fail("token issued without credit");
          credit_count -= int'(t.credit);
          inflight.push_back(t);
          inflight_due.push_back(cycle + delay);
          last_progress = cycle;
        end else begin
          credit_waits++;
        end
      end

      clear_inputs();
      if (inflight.size() != 0 && inflight_due[0] <= cycle) begin
        t = inflight.pop_front();
        void'(inflight_due.pop_front());
        deliver_cycle[t.seq] = cycle;
        if (beats_of_token.exists(t.seq)) beats_inside += beats_of_token[t.seq];
        drive(t);
      end

      #1;
      if (count_bubbles && tready && beats_inside >= 8) begin
        window_cycles++;
        if (tvalid) window_beats++;
        else bubbles++;
      end
      if (tvalid && tready) begin
        handshakes++;
        beats_inside--;
        last_progress = cycle;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected beat %h %h", tuser, tdata));
        end else begin
          want = expected.pop_front();
          if (tdata !== want.data || tuser !== want.user || tlast !== want.last) begin
            fail($sformatf("beat user %h data %h last %0d, expected user %h data %h last %0d",
                           tuser, tdata, tlast, want.user, want.data, want.last));
          end
          if (deliver_cycle.exists(want.seq)) begin
            if (cycle - deliver_cycle[want.seq] > max_latency) begin
              max_latency = int'(cycle - deliver_cycle[want.seq]);
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // test helpers
  // ---------------------------------------------------------------------
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    pending.delete();
    inflight.delete();
    inflight_due.delete();
    expected.delete();
    deliver_cycle.delete();
    beats_of_token.delete();
    beats_inside = 0;
    credit_count = 128;
    hold_issue   = 1'b0;
    #2;
    rst_n = 1'b1;
  endtask

  // run until every token has gone and every beat has come out
  task automatic drain(string name, int limit = 200000);
    longint start = cycle;
    last_progress = cycle;
    while (pending.size() != 0 || inflight.size() != 0 || expected.size() != 0 || tvalid) begin
      @(negedge clk);
      if (cycle - last_progress > 5000 || cycle - start > limit) begin
        fail($sformatf("%s stalled: %0d tokens waiting, %0d in flight, %0d beats missing, credits %0d",
                       name, pending.size(), inflight.size(), expected.size(), credit_count));
        break;
      end
    end
    repeat (4) @(negedge clk);
    check(!tvalid, "beat left over after the expected stream");
    check(credit_count == 128, $sformatf("%0d credits after the stream, expected 128", credit_count));
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  task automatic t_latency();
    int prbs[$];
    reset_dut();
    ready_mode = READY_ALWAYS;
    delay      = 0;
    issue_rate = 100;
    max_latency = 0;
    for (int i = 0; i < 20; i++) begin
      prbs = '{20 * i, 20 * i + 1};
      add_run(2'(i), 7'(i), 4'(i % 14), prbs, i % 2);
      drain("latency");
      repeat (below(6)) @(negedge clk);
    end
    add_marker(2'd1, 7'd3, 4'd2, 1'b1, 100);
    drain("latency");
    $display("  empty FIFO: a beat leaves at most %0d cycles after the token that completes it",
             max_latency);
    check(max_latency <= 4, $sformatf("beat took %0d cycles through an empty FIFO", max_latency));
    finish_test("latency_empty_fifo");
  endtask

  task automatic t_no_credit_wait();
    reset_dut();
    ready_mode = READY_ALWAYS;
    delay      = 24;
    issue_rate = 100;
    credit_waits = 0;
    random_stream(60, 0, 60, 20, 30);
    drain("no_credit_wait");
    check(credit_waits == 0, $sformatf("input waited %0d cycles for credit with the output ready",
                                       credit_waits));
    finish_test("no_credit_wait_when_ready");
  endtask

  task automatic t_random(string name, int mode, int pipe, int rate, int items, int markers,
                          int max_prbs, int gaps);
    reset_dut();
    ready_mode = mode;
    delay      = pipe;
    issue_rate = rate;
    random_stream(items, markers, max_prbs, gaps, 40);
    drain(name);
    finish_test(name);
  endtask

  // The FIFO is filled while the output is stopped, and then must drain at
  // one beat a cycle with no input.
  task automatic t_drain_rate();
    int beats;
    int bubbles;
    longint first;
    reset_dut();
    ready_mode = READY_NEVER;
    delay      = 8;
    issue_rate = 100;
    random_stream(40, 10, 30, 30, 40);
    while (!(credit_count < 2 && inflight.size() == 0) && pending.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    hold_issue = 1'b1;
    handshakes = 0;
    ready_mode = READY_ALWAYS;
    while (!tvalid) @(negedge clk);
    first = cycle;
    while (tvalid) begin
      @(negedge clk);
    end
    beats = handshakes;
    bubbles = int'(cycle - first) - beats;
    $display("  drain of a full FIFO: %0d beats in %0d cycles", beats, cycle - first);
    check(beats >= 120, $sformatf("FIFO held only %0d beats when the credits ran out", beats));
    check(bubbles == 0, $sformatf("%0d idle cycles while the FIFO drained", bubbles));
    hold_issue = 1'b0;
    drain("drain_rate");
    finish_test("drain_rate_one_beat_a_cycle");
  endtask

  task automatic t_marker_burst();
    reset_dut();
    delay      = 0;
    issue_rate = 100;
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < 150; i++) add_marker(2'(i), 7'(i), 4'(i % 14), i % 7 != 0, below(275));
    drain("marker_burst_ready");
    ready_mode = READY_NEVER;
    for (int i = 0; i < 150; i++) add_marker(2'(i), 7'(i), 4'(i % 14), 1'b1, below(275));
    repeat (300) @(negedge clk);
    ready_mode = READY_HALF;
    drain("marker_burst_stalled");
    finish_test("marker_bursts");
  endtask

  // Runs far longer than the 128 credits, which only work when unused
  // credits come back before the run ends.
  task automatic t_long_runs();
    int prbs[$];
    reset_dut();
    delay      = 40;
    issue_rate = 100;
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < 4; i++) begin
      prbs.delete();
      for (int p = 0; p < 275; p++) prbs.push_back(p);
      add_run(2'(i), 7'd9, 4'd1, prbs, 1'b1);
    end
    drain("long_runs_ready");
    ready_mode = READY_BURSTS;
    for (int i = 0; i < 4; i++) begin
      prbs.delete();
      for (int p = 0; p < 275; p++) if (p % 37 != 5) prbs.push_back(p);
      add_run(2'(i), 7'd10, 4'd2, prbs, 1'b1);
    end
    drain("long_runs_bursts");
    finish_test("long_runs");
  endtask

  task automatic t_reset_mid_stream();
    reset_dut();
    delay      = 5;
    issue_rate = 100;
    ready_mode = READY_HALF;
    random_stream(30, 10, 20, 30, 40);
    repeat (150) @(negedge clk);
    check(tvalid, "no beat waiting before the reset");
    rst_n = 1'b0;
    #1;
    check(!tvalid, "tvalid high while rst_n is low");
    pending.delete();
    inflight.delete();
    inflight_due.delete();
    expected.delete();
    beats_of_token.delete();
    beats_inside = 0;
    repeat (2) @(negedge clk);
    check(!tvalid, "tvalid high in reset");
    credit_count = 128;
    #2;
    rst_n = 1'b1;
    @(negedge clk);
    check(!tvalid && credit_return == 0, "FIFO not empty after reset");
    random_stream(20, 10, 20, 30, 40);
    drain("after_reset");
    finish_test("reset_mid_stream");
  endtask

  // After a stop of the output has filled the RAM section, the output is
  // expected to send a beat in every ready cycle while the unit holds beats,
  // with the input still sending. The single RAM port is shared between
  // those reads and the writes of the new beats, so this is not met.
  task automatic t_ram_drain_with_input(string name, int max_prbs, int gaps);
    reset_dut();
    delay      = 24;
    issue_rate = 100;
    ready_mode = READY_NEVER;
    random_stream(80, 0, max_prbs, gaps, 20);
    while (credit_count >= 2 || inflight.size() != 0) @(negedge clk);
    repeat (10) @(negedge clk);
    bubbles       = 0;
    window_cycles = 0;
    window_beats  = 0;
    count_bubbles = 1'b1;
    ready_mode    = READY_ALWAYS;
    drain(name);
    count_bubbles = 1'b0;
    $display("  %s: %0d beats in %0d ready cycles with beats inside the unit", name, window_beats,
             window_cycles);
    check(bubbles == 0, $sformatf("%0d ready cycles without a beat while the unit held beats",
                                  bubbles));
    finish_test(name);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h1234_5678 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    rst_n  = 1'b0;
    tready = 1'b0;
    clear_inputs();

    t_latency();
    t_no_credit_wait();
    t_random("random_ready_always", READY_ALWAYS, 0, 100, 200, 10, 40, 25);
    t_random("random_half_ready", READY_HALF, 12, 100, 200, 15, 40, 25);
    t_random("random_mostly_ready", READY_MOSTLY, 40, 70, 200, 15, 20, 40);
    t_random("random_ready_bursts", READY_BURSTS, 7, 100, 300, 15, 60, 20);
    t_random("random_single_prb_runs", READY_HALF, 3, 100, 400, 20, 1, 0);
    t_drain_rate();
    t_marker_burst();
    t_long_runs();
    t_reset_mid_stream();
    t_ram_drain_with_input("ram_drain_with_input_contiguous", 100, 0);
    t_ram_drain_with_input("ram_drain_with_input_single_prb", 1, 0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ceq_pack unit tests failed");
    $finish;
  end

endmodule
