// Unit testbench of kpd_ceq_eq against a model of the combining and scaling rules
`include "kpd_ceq_defs.vh"

module tb_kpd_ceq_eq;

  localparam int LATENCY = 7;
  localparam int LATENCY_TARGET = 10;

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             est_valid;
  logic                             est_marker;
  logic                             est_zero_valid;
  logic [      `KPD_CEQ_CELL_W-1:0] est_cell;
  logic [      `KPD_CEQ_SLOT_W-1:0] est_slot;
  logic [       `KPD_CEQ_SYM_W-1:0] est_symbol;
  logic [       `KPD_CEQ_PRB_W-1:0] est_prb;
  logic [     `KPD_CEQ_GROUP_W-1:0] est_group;
  logic                             est_run_start;
  logic                             est_run_end;
  logic                             est_adjacent;
  logic                             est_tlast;
  logic [                      1:0] est_antennas;
  logic [    `KPD_CEQ_CREDIT_W-1:0] est_credit;
  logic [   `KPD_CEQ_PAYLOAD_W-1:0] est_payload;
  logic [   `KPD_CEQ_PAYLOAD_W-1:0] est_channel;
  logic [     `KPD_CEQ_SCALE_W-1:0] est_scale_mant;
  logic [     `KPD_CEQ_SHIFT_W-1:0] est_scale_shift;
  wire                              eq_valid;
  wire                              eq_marker;
  wire                              eq_zero_valid;
  wire  [      `KPD_CEQ_CELL_W-1:0] eq_cell;
  wire  [      `KPD_CEQ_SLOT_W-1:0] eq_slot;
  wire  [       `KPD_CEQ_SYM_W-1:0] eq_symbol;
  wire  [       `KPD_CEQ_PRB_W-1:0] eq_prb;
  wire  [     `KPD_CEQ_GROUP_W-1:0] eq_group;
  wire                              eq_run_end;
  wire                              eq_adjacent;
  wire                              eq_tlast;
  wire  [    `KPD_CEQ_CREDIT_W-1:0] eq_credit;
  wire  [`KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr;
  wire  [                      2:0] ev_saturated;
  wire  [      `KPD_CEQ_CELL_W-1:0] ev_saturated_cell;

  always #5 clk = ~clk;

  kpd_ceq_eq dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .est_valid        (est_valid),
      .est_marker       (est_marker),
      .est_zero_valid   (est_zero_valid),
      .est_cell         (est_cell),
      .est_slot         (est_slot),
      .est_symbol       (est_symbol),
      .est_prb          (est_prb),
      .est_group        (est_group),
      .est_run_start    (est_run_start),
      .est_run_end      (est_run_end),
      .est_adjacent     (est_adjacent),
      .est_tlast        (est_tlast),
      .est_antennas     (est_antennas),
      .est_credit       (est_credit),
      .est_payload      (est_payload),
      .est_channel      (est_channel),
      .est_scale_mant   (est_scale_mant),
      .est_scale_shift  (est_scale_shift),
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
      .ev_saturated     (ev_saturated),
      .ev_saturated_cell(ev_saturated_cell)
  );

  // bookkeeping
  int     errors = 0;
  int     passed = 0;
  int     failed = 0;
  string  first_error;
  longint cycle = 0;
  int     tokens_checked = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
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

  // model, written from the equalizer rules
  function automatic longint round_shift(longint value, int k);
    if (k == 0) return value;
    return (value + (longint'(1) <<< (k - 1))) >>> k;
  endfunction

  function automatic longint saturate(longint value, int bits);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  typedef struct {
    longint                           due;
    logic                             marker;
    logic                             zero_valid;
    logic [`KPD_CEQ_CELL_W-1:0]       cell_id;
    logic [`KPD_CEQ_SLOT_W-1:0]       slot;
    logic [`KPD_CEQ_SYM_W-1:0]        symbol;
    logic [`KPD_CEQ_PRB_W-1:0]        prb;
    logic [`KPD_CEQ_GROUP_W-1:0]      group;
    logic                             run_end;
    logic                             adjacent;
    logic                             tlast;
    logic [`KPD_CEQ_CREDIT_W-1:0]     credit;
    logic [`KPD_CEQ_GROUP_LLRS_W-1:0] llr;
    int                               saturated;
  } token_t;

  token_t expected[$];
  bit shift_seen[48];
  bit sat_seen[7];
  bit ant_seen[4];
  bit mant_zero_seen;
  bit mant_max_seen;
  bit t_sat_seen;

  function automatic logic signed [15:0] lane_part(logic [`KPD_CEQ_PAYLOAD_W-1:0] bus, int lane,
                                                   int imag);
    return bus[32*lane+16*imag+:16];
  endfunction

  // expected output of the token now on the est_* inputs, with its own scale
  function automatic token_t model_token();
    token_t tok;
    int antennas;
    logic [15:0] mant = est_scale_mant;
    logic [5:0] shift = est_scale_shift;
    tok.due        = cycle + LATENCY;
    tok.marker     = est_marker;
    tok.zero_valid = est_zero_valid;
    tok.cell_id    = est_cell;
    tok.slot       = est_slot;
    tok.symbol     = est_symbol;
    tok.prb        = est_prb;
    tok.group      = est_group;
    tok.run_end    = est_run_end;
    tok.adjacent   = est_adjacent;
    tok.tlast      = est_tlast;
    tok.credit     = est_credit;
    tok.llr        = '0;
    tok.saturated  = 0;
    antennas       = (est_antennas == 2'd0) ? 1 : (est_antennas == 2'd1) ? 2 : 4;
    if (est_marker) return tok;
    ant_seen[est_antennas] = 1'b1;
    shift_seen[shift]      = 1'b1;
    if (mant == 16'd0) mant_zero_seen = 1'b1;
    if (mant == 16'hFFFF) mant_max_seen = 1'b1;
    for (int re = 0; re < 3; re++) begin
      longint z[2];
      z[0] = 0;
      z[1] = 0;
      for (int a = 0; a < antennas; a++) begin
        longint yi = lane_part(est_payload, 3 * a + re, 0);
        longint yq = lane_part(est_payload, 3 * a + re, 1);
        longint hi = lane_part(est_channel, 3 * a + re, 0);
        longint hq = lane_part(est_channel, 3 * a + re, 1);
        z[0] += hi * yi + hq * yq;
        z[1] += hi * yq - hq * yi;
      end
      for (int p = 0; p < 2; p++) begin
        longint scaled = round_shift(z[p], shift);
        longint t = saturate(scaled, 16);
        longint llr = round_shift(t * longint'(mant), 15);
        longint out;
        if (t != scaled) t_sat_seen = 1'b1;
        if (llr > 31 || llr < -31) tok.saturated++;
        out = (llr > 31) ? 31 : (llr < -31) ? -31 : llr;
        tok.llr[12*re+6*p+:6] = out[5:0];
      end
    end
    sat_seen[tok.saturated] = 1'b1;
    return tok;
  endfunction

  // output monitor
  token_t tok;

  always @(posedge clk) begin
    if (rst_n) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        tok = expected.pop_front();
        tokens_checked++;
        if (!eq_valid) fail($sformatf("cycle %0d: token missing", cycle));
        else begin
          if ({eq_marker, eq_zero_valid, eq_cell, eq_slot, eq_symbol, eq_prb, eq_group,
               eq_run_end, eq_adjacent, eq_tlast, eq_credit} !=
              {tok.marker, tok.zero_valid, tok.cell_id, tok.slot, tok.symbol, tok.prb, tok.group,
               tok.run_end, tok.adjacent, tok.tlast, tok.credit})
            fail($sformatf(
                 "cycle %0d: token fields %h, expected %h",
                 cycle,
                 {
                   eq_marker,
                   eq_zero_valid,
                   eq_cell,
                   eq_slot,
                   eq_symbol,
                   eq_prb,
                   eq_group,
                   eq_run_end,
                   eq_adjacent,
                   eq_tlast,
                   eq_credit
                 },
                 {
                   tok.marker,
                   tok.zero_valid,
                   tok.cell_id,
                   tok.slot,
                   tok.symbol,
                   tok.prb,
                   tok.group,
                   tok.run_end,
                   tok.adjacent,
                   tok.tlast,
                   tok.credit
                 }
                 ));
          if (eq_llr !== tok.llr)
            fail($sformatf("cycle %0d: llr %h, expected %h", cycle, eq_llr, tok.llr));
          if (ev_saturated != tok.saturated[2:0] || ev_saturated_cell != tok.cell_id)
            fail($sformatf(
                 "cycle %0d: saturated %0d of cell %0d, expected %0d",
                 cycle,
                 ev_saturated,
                 ev_saturated_cell,
                 tok.saturated
                 ));
        end
      end else begin
        if (eq_valid) fail($sformatf("cycle %0d: unexpected token", cycle));
        if (ev_saturated != 3'd0) fail($sformatf("cycle %0d: saturation without token", cycle));
      end
    end
  end

  // stimulus
  function automatic logic [15:0] sample (int style);
    case (style)
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return 16'(($urandom % 64) - 32);
      3: return ($urandom % 2) ? 16'h8000 : 16'h7FFF;
      default: return 16'($urandom);
    endcase
  endfunction

  task automatic idle_inputs();
    est_valid       = 1'b0;
    est_marker      = 1'b0;
    est_zero_valid  = 1'b0;
    est_run_start   = 1'b0;
    est_run_end     = 1'b0;
    est_adjacent    = 1'b0;
    est_tlast       = 1'b0;
    est_payload     = {12{32'($urandom)}};
    est_channel     = {12{32'($urandom)}};
    est_scale_mant  = 16'($urandom);
    est_scale_shift = 6'($urandom);
  endtask

  // Scale of the tokens sent next: a random one, or a fixed shift with a
  // random M or with M = 65535.
  int scale_mode = 0;
  int fixed_shift = 0;
  logic [15:0] next_mant;
  logic [5:0] next_shift;

  task automatic pick_scale();
    int pick = $urandom % 8;
    next_mant  = (pick == 0) ? 16'd0 : (pick == 1) ? 16'hFFFF : 16'($urandom);
    next_shift = (scale_mode == 0) ? 6'($urandom % 48) : 6'(fixed_shift);
    if (scale_mode == 2) next_mant = 16'hFFFF;
  endtask

  // one token in the next cycle, driven after the falling edge
  task automatic send(bit run_start, bit marker, int style, logic [1:0] token_cell,
                      logic [1:0] antennas);
    @(negedge clk);
    est_valid       = 1'b1;
    est_marker      = marker;
    est_zero_valid  = 1'($urandom);
    est_cell        = token_cell;
    est_antennas    = antennas;
    est_slot        = 7'($urandom);
    est_symbol      = 4'($urandom);
    est_prb         = 9'($urandom);
    est_group       = 2'($urandom % 3);
    est_run_start   = run_start;
    est_run_end     = 1'($urandom);
    est_adjacent    = 1'($urandom);
    est_tlast       = 1'($urandom);
    est_credit      = 2'($urandom);
    est_scale_mant  = next_mant;
    est_scale_shift = next_shift;
    for (int lane = 0; lane < 12; lane++) begin
      est_payload[32*lane+:16]    = sample(style);
      est_payload[32*lane+16+:16] = sample(style);
      est_channel[32*lane+:16]    = sample(style);
      est_channel[32*lane+16+:16] = sample(style);
    end
    expected.push_back(model_token());
  endtask

  task automatic gap();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic drain();
    @(negedge clk);
    idle_inputs();
    repeat (LATENCY + 3) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d tokens never came out", expected.size()));
  endtask

  // a run of the given length, with one scale or a scale on every token
  task automatic send_run(int length, int style, bit gaps, bit token_scales = 1'b0);
    logic [1:0] run_cell = 2'($urandom);
    logic [1:0] antennas = 2'($urandom);
    for (int k = 0; k < length; k++) begin
      if (k == 0 || token_scales) pick_scale();
      send(k == 0, 1'b0, style, run_cell, antennas);
      if (gaps && ($urandom % 4 == 0)) gap();
    end
  endtask

  task automatic t_random();
    scale_mode = 0;
    for (int run = 0; run < 600; run++) send_run(1 + $urandom % 40, 5 + $urandom % 2, 1'b1);
    drain();
    finish_test("random runs with gaps");
  endtask

  task automatic t_extremes();
    for (int style = 0; style < 4; style++) begin
      for (int shift = 0; shift < 48; shift++) begin
        fixed_shift = shift;
        scale_mode  = 1;
        send_run(3, style, 1'b0);
        scale_mode = 2;
        send_run(2, style, 1'b0);
      end
    end
    drain();
    finish_test("extreme samples at every shift");
  endtask

  task automatic t_shift_sweep();
    scale_mode = 1;
    for (int shift = 0; shift < 48; shift++) begin
      fixed_shift = shift;
      for (int k = 0; k < 30; k++) send_run(1 + $urandom % 4, 4 + $urandom % 3, 1'b0);
    end
    drain();
    finish_test("every shift with random samples");
  endtask

  task automatic t_markers();
    scale_mode = 0;
    for (int k = 0; k < 400; k++) begin
      if ($urandom % 3 == 0) begin
        pick_scale();
        send(1'b0, 1'b1, 4, 2'($urandom), 2'($urandom));
      end else send_run(1 + $urandom % 6, 4 + $urandom % 3, 1'b0);
    end
    drain();
    finish_test("close markers between runs");
  endtask

  task automatic t_run_every_token();
    scale_mode = 0;
    for (int k = 0; k < 3000; k++) begin
      pick_scale();
      send(1'b1, 1'b0, 4 + $urandom % 3, 2'($urandom), 2'($urandom));
    end
    drain();
    finish_test("a new run and scale on every token");
  endtask

  // Only the token's own scale counts, never one taken at the run's start.
  task automatic t_scale_every_token();
    scale_mode = 0;
    for (int run = 0; run < 200; run++) send_run(2 + $urandom % 20, 4 + $urandom % 3, 1'b1, 1'b1);
    drain();
    finish_test("a scale of its own on every token of a run");
  endtask

  task automatic t_coverage();
    for (int e = 0; e < 48; e++) if (!shift_seen[e]) fail($sformatf("shift %0d never used", e));
    for (int s = 0; s < 7; s++)
      if (!sat_seen[s]) fail($sformatf("%0d saturated LLRs never seen", s));
    for (int a = 0; a < 4; a++) if (!ant_seen[a]) fail($sformatf("antenna code %0d never used", a));
    if (!mant_zero_seen || !mant_max_seen) fail("M = 0 or M = 65535 never used");
    if (!t_sat_seen) fail("t never saturated");
    if (LATENCY > LATENCY_TARGET) fail("latency above the target");
    finish_test("coverage of shifts, saturation counts, antennas and M");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n        = 1'b0;
    est_cell     = '0;
    est_slot     = '0;
    est_symbol   = '0;
    est_prb      = '0;
    est_group    = '0;
    est_antennas = '0;
    est_credit   = '0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    t_random();
    t_extremes();
    t_shift_sweep();
    t_markers();
    t_run_every_token();
    t_scale_every_token();
    t_coverage();

    $display("tokens checked: %0d, latency %0d cycles", tokens_checked, LATENCY);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ceq_eq unit tests failed");
    $finish;
  end

  // cycle watchdog
  initial begin
    #50_000_000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
