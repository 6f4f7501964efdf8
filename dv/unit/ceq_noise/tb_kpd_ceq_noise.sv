// Unit testbench of kpd_ceq_noise against a model of the tracker and scale rules
`include "kpd_ceq_defs.vh"

module tb_kpd_ceq_noise;

  localparam int CELLS = `KPD_CEQ_CELLS;
  localparam int CFG_W = `KPD_CEQ_CELL_CFG_W;
  localparam int CLOSE_DEADLINE = 35;
  localparam int TAKE_DEADLINE = 32;
  localparam int COUNT_MAX = 3296;
  localparam longint SAMPLE_MAX = (longint'(1) << 33) - 1;
  localparam longint SIGMA_MAX = (longint'(1) << 32) - 1;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   noise_valid;
  logic [            1:0] noise_cell;
  logic [           34:0] noise_sum;
  logic [            2:0] noise_count;
  logic                   noise_close;
  logic [CELLS*CFG_W-1:0] cell_active;
  logic [           31:0] noise_floor;
  logic [      CELLS-1:0] commit_take;
  wire  [      CELLS-1:0] update_done;
  wire  [   CELLS*16-1:0] scale_mant;
  wire  [    CELLS*6-1:0] scale_shift;
  wire  [   CELLS*32-1:0] noise_est;
  wire  [      CELLS-1:0] ev_floor;

  always #5 clk = ~clk;

  kpd_ceq_noise dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .noise_valid(noise_valid),
      .noise_cell (noise_cell),
      .noise_sum  (noise_sum),
      .noise_count(noise_count),
      .noise_close(noise_close),
      .cell_active(cell_active),
      .noise_floor(noise_floor),
      .commit_take(commit_take),
      .update_done(update_done),
      .scale_mant (scale_mant),
      .scale_shift(scale_shift),
      .noise_est  (noise_est),
      .ev_floor   (ev_floor)
  );

  // bookkeeping
  int     errors = 0;
  int     passed = 0;
  int     failed = 0;
  string  first_error;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
  endfunction

  int worst_close;
  int worst_take;
  int worst_close_all;
  int worst_take_all;

  task automatic finish_test(string name);
    if (errors == 0) begin
      $display("PASS %s (slowest answers: close %0d, copy %0d cycles)", name, worst_close,
               worst_take);
      passed++;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      failed++;
    end
    errors = 0;
    worst_close_all = (worst_close > worst_close_all) ? worst_close : worst_close_all;
    worst_take_all = (worst_take > worst_take_all) ? worst_take : worst_take_all;
    worst_close = 0;
    worst_take = 0;
  endtask

  // ---------------------------------------------------------------------
  // model, written from the tracker and scale rules
  // ---------------------------------------------------------------------
  typedef struct {
    bit        enable;
    bit [1:0]  antennas;
    bit [3:0]  alpha;
    bit [15:0] llr_scale;
    bit [31:0] noise_init;
  } settings_t;

  typedef struct {
    bit     is_close;
    longint issued;
    longint sigma2;
    int     mant;
    int     shift;
    bit     floor_hit;
  } request_t;

  settings_t active           [CELLS];
  settings_t shadow           [CELLS];
  bit        take_next        [CELLS];
  longint    m_sum            [CELLS];
  int        m_count          [CELLS];
  longint    m_sigma2         [CELLS];
  request_t  requests         [CELLS] [$];
  int        answered         [CELLS];
  int        floor_seen       [CELLS];
  int        floor_expected   [CELLS];
  bit        close_open       [CELLS];
  longint    last_take        [CELLS];
  bit        shift_seen       [   48];
  bit        alpha_seen       [   16];
  int        floor_events;
  int        enabling_takes;
  int        plain_takes;
  int        zero_closes;
  int        saturated_closes;
  int        max_owed;

  function automatic longint floor_value();
    return (noise_floor == 32'd0) ? 1 : longint'(noise_floor);
  endfunction

  // M and e straight from the definition of Q(e)
  function automatic void model_scale(longint sigma2, int x, output int mant, output int shift);
    bit [127:0] q;
    mant  = 0;
    shift = 0;
    if (x == 0 || sigma2 == 0) return;
    q = (128'(x) << 7) / 128'(sigma2);
    if (q >= 128'd32768) begin
      mant = (q > 128'd65535) ? 65535 : int'(q);
      return;
    end
    for (int e = 1; e <= 47; e++) begin
      q = (128'(x) << (7 + e)) / 128'(sigma2);
      if (q >= 128'd32768 || e == 47) begin
        mant  = int'(q);
        shift = e;
        return;
      end
    end
  endfunction

  function automatic void record(int c, bit is_close, bit floor_hit);
    request_t req;
    req.is_close  = is_close;
    req.issued    = cycle;
    req.sigma2    = m_sigma2[c];
    req.floor_hit = floor_hit;
    model_scale(m_sigma2[c], int'(active[c].llr_scale), req.mant, req.shift);
    requests[c].push_back(req);
  endfunction

  function automatic void model_sample(int c, longint sum, int count);
    m_sum[c] += sum;
    m_count[c] += count;
  endfunction

  function automatic void model_close(int c);
    bit floor_hit = 1'b0;
    alpha_seen[active[c].alpha] = 1'b1;
    if (m_count[c] == 0) begin
      zero_closes++;
    end else begin
      longint measured = m_sum[c] / (2 * longint'(m_count[c]));
      longint next;
      if (measured > SIGMA_MAX) begin
        measured = SIGMA_MAX;
        saturated_closes++;
      end
      next = m_sigma2[c] + ((measured - m_sigma2[c]) >>> active[c].alpha);
      floor_hit = (next < floor_value());
      m_sigma2[c] = floor_hit ? floor_value() : next;
    end
    m_sum[c]   = 0;
    m_count[c] = 0;
    if (floor_hit) floor_events++;
    record(c, 1'b1, floor_hit);
  endfunction

  function automatic void model_take(int c);
    bit was_enabled = active[c].enable;
    active[c] = shadow[c];
    if (!was_enabled && active[c].enable) begin
      m_sigma2[c] = (longint'(active[c].noise_init) > floor_value()) ?
          longint'(active[c].noise_init) : floor_value();
      m_sum[c] = 0;
      m_count[c] = 0;
      enabling_takes++;
    end else begin
      plain_takes++;
    end
    record(c, 1'b0, 1'b0);
  endfunction

  function automatic logic [CFG_W-1:0] pack(settings_t s);
    logic [CFG_W-1:0] v;
    v                        = '0;
    v[`KPD_CEQ_C_ENABLE]     = s.enable;
    v[`KPD_CEQ_C_ANTENNAS]   = s.antennas;
    v[`KPD_CEQ_C_ALPHA]      = s.alpha;
    v[`KPD_CEQ_C_LLR_SCALE]  = s.llr_scale;
    v[`KPD_CEQ_C_NOISE_INIT] = s.noise_init;
    return v;
  endfunction

  function automatic int outstanding(int c);
    return requests[c].size() - answered[c];
  endfunction

  function automatic bit all_idle();
    for (int c = 0; c < CELLS; c++) if (outstanding(c) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------
  // monitor: every answer in order, within its deadline, showing the state
  // after its request or a later one
  // ---------------------------------------------------------------------
  function automatic void check_answer(int c);
    request_t req;
    int limit;
    int latency;
    bit sigma_ok;
    bit scale_ok;
    if (ev_floor[c]) floor_seen[c]++;
    if (outstanding(c) > max_owed) max_owed = outstanding(c);
    if (outstanding(c) != 0) begin
      req   = requests[c][answered[c]];
      limit = req.is_close ? CLOSE_DEADLINE : TAKE_DEADLINE;
      if (cycle - req.issued > limit && !update_done[c])
        fail($sformatf(
             "cycle %0d: cell %0d request %0d not answered within %0d cycles",
             cycle,
             c,
             answered[c],
             limit
             ));
    end
    if (!update_done[c]) return;
    if (outstanding(c) == 0) begin
      fail($sformatf("cycle %0d: cell %0d answered without a request", cycle, c));
      return;
    end
    req      = requests[c][answered[c]];
    latency  = int'(cycle - req.issued);
    sigma_ok = 1'b0;
    scale_ok = 1'b0;
    if (req.is_close && latency > worst_close) worst_close = latency;
    if (!req.is_close && latency > worst_take) worst_take = latency;
    if (latency > (req.is_close ? CLOSE_DEADLINE : TAKE_DEADLINE))
      fail($sformatf(
           "cycle %0d: cell %0d request %0d answered after %0d cycles",
           cycle,
           c,
           answered[c],
           latency
           ));
    for (int j = answered[c]; j < requests[c].size(); j++) begin
      if (requests[c][j].sigma2 == longint'(noise_est[32*c+:32])) sigma_ok = 1'b1;
      if (requests[c][j].mant == int'(scale_mant[16*c+:16]) &&
          requests[c][j].shift == int'(scale_shift[6*c+:6]))
        scale_ok = 1'b1;
    end
    if (!sigma_ok)
      fail($sformatf(
           "cycle %0d: cell %0d answer %0d shows sigma2 %0d, expected %0d",
           cycle,
           c,
           answered[c],
           noise_est[32*c+:32],
           req.sigma2
           ));
    if (!scale_ok)
      fail($sformatf(
           "cycle %0d: cell %0d answer %0d shows M %0d e %0d, expected %0d %0d",
           cycle,
           c,
           answered[c],
           scale_mant[16*c+:16],
           scale_shift[6*c+:6],
           req.mant,
           req.shift
           ));
    if (sigma_ok && scale_ok) shift_seen[scale_shift[6*c+:6]] = 1'b1;
    if (req.floor_hit) floor_expected[c]++;
    if (req.is_close) begin
      close_open[c] = 1'b0;
      if (floor_seen[c] != floor_expected[c])
        fail($sformatf(
             "cycle %0d: cell %0d floor events %0d, expected %0d",
             cycle,
             c,
             floor_seen[c],
             floor_expected[c]
             ));
    end
    answered[c]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CELLS; c++) check_answer(c);
    end
  end

  // ---------------------------------------------------------------------
  // stimulus
  // ---------------------------------------------------------------------
  int sample_style = 0;
  int close_rate = 20;
  int sample_rate = 2;
  int take_rate = 40;
  int take_spacing = 2;
  int enable_bias = 2;

  function automatic settings_t random_settings();
    settings_t s;
    int pick = $urandom % 10;
    s.enable = ($urandom % enable_bias) != 0;
    s.antennas = 2'($urandom);
    s.alpha = 4'($urandom);
    s.llr_scale  = (pick == 0) ? 16'd0 : (pick == 1) ? 16'hFFFF : (pick == 2) ? 16'd1 :
        (pick == 3) ? 16'h0400 : 16'($urandom);
    pick = $urandom % 8;
    s.noise_init = (pick == 0) ? 32'hFFFF_FFFF : (pick == 1) ? 32'd0 : (pick == 2) ? 32'd1 :
        (pick == 3) ? 32'($urandom % 64) : 32'($urandom) >> ($urandom % 32);
    return s;
  endfunction

  function automatic longint random_sample();
    case (sample_style)
      0: return longint'($urandom) * longint'($urandom % 3);
      1: return longint'($urandom % 4);
      2: return SAMPLE_MAX;
      default: return longint'({$urandom, $urandom}) & SAMPLE_MAX >> ($urandom % 34);
    endcase
  endfunction

  // a copy made in the previous cycle is seen from this one
  task automatic apply_copies();
    for (int c = 0; c < CELLS; c++) begin
      if (take_next[c]) begin
        cell_active[c*CFG_W+:CFG_W] = pack(shadow[c]);
        take_next[c] = 1'b0;
      end
    end
  endtask

  // drive one cycle of stimulus and apply it to the model in the same order
  // as the tracker: samples, then the close, then any copy
  task automatic step(bit allow_close, bit allow_take);
    int cell_pick;
    @(negedge clk);
    apply_copies();
    noise_valid = 1'b0;
    noise_close = 1'b0;
    noise_sum   = 35'($urandom);
    noise_count = 3'($urandom);
    commit_take = '0;
    cell_pick   = $urandom % CELLS;
    noise_cell  = 2'(cell_pick);
    if (($urandom % sample_rate) == 0) begin
      int n = $urandom % 5;
      longint sum = 0;
      if (m_count[cell_pick] + n > COUNT_MAX) n = 0;
      for (int k = 0; k < n; k++) sum += random_sample();
      noise_valid = 1'b1;
      noise_sum   = 35'(sum);
      noise_count = 3'(n);
      model_sample(cell_pick, sum, n);
    end
    if (allow_close && !close_open[cell_pick] && ($urandom % close_rate) == 0) begin
      noise_close = 1'b1;
      close_open[cell_pick] = 1'b1;
      model_close(cell_pick);
    end
    if (allow_take) begin
      for (int c = 0; c < CELLS; c++) begin
        if (cycle - last_take[c] >= take_spacing && ($urandom % take_rate) == 0) begin
          shadow[c] = random_settings();
          commit_take[c] = 1'b1;
          take_next[c] = 1'b1;
          last_take[c] = cycle;
          model_take(c);
        end
      end
    end
  endtask

  task automatic settle();
    int guard = 0;
    while (!all_idle() && guard < 200) begin
      step(1'b0, 1'b0);
      guard++;
    end
    step(1'b0, 1'b0);
    step(1'b0, 1'b0);
    if (!all_idle()) fail("requests still open after 200 cycles");
    for (int c = 0; c < CELLS; c++) begin
      int mant;
      int shift;
      model_scale(m_sigma2[c], int'(active[c].llr_scale), mant, shift);
      if (longint'(noise_est[32*c+:32]) != m_sigma2[c])
        fail($sformatf(
             "cell %0d at rest: sigma2 %0d, expected %0d", c, noise_est[32*c+:32], m_sigma2[c]));
      if (int'(scale_mant[16*c+:16]) != mant || int'(scale_shift[6*c+:6]) != shift)
        fail($sformatf(
             "cell %0d at rest: M %0d e %0d, expected %0d %0d",
             c,
             scale_mant[16*c+:16],
             scale_shift[6*c+:6],
             mant,
             shift
             ));
    end
  endtask

  // a copy of one cell with the given settings, then rest
  task automatic take_now(int c, settings_t s);
    @(negedge clk);
    apply_copies();
    noise_valid = 1'b0;
    noise_close = 1'b0;
    shadow[c] = s;
    commit_take = '0;
    commit_take[c] = 1'b1;
    take_next[c] = 1'b1;
    last_take[c] = cycle;
    model_take(c);
  endtask

  task automatic t_reset_values();
    for (int c = 0; c < CELLS; c++) begin
      if (noise_est[32*c+:32] != 32'd0 || scale_mant[16*c+:16] != 16'd0 ||
          scale_shift[6*c+:6] != 6'd0 || update_done[c] || ev_floor[c])
        fail($sformatf("cell %0d not at its reset values", c));
    end
    // a copy that leaves a cell disabled recomputes from sigma2 = 0
    take_now(2,
             '{
                 enable: 1'b0,
                 antennas: 2'd0,
                 alpha: 4'd3,
                 llr_scale: 16'h0400,
                 noise_init: 32'd100
             });
    settle();
    finish_test("reset values and a copy before any enable");
  endtask

  task automatic t_random_mix(int cycles);
    for (int c = 0; c < CELLS; c++) begin
      settings_t s = random_settings();
      s.enable = 1'b1;
      take_now(c, s);
    end
    for (int k = 0; k < cycles; k++) begin
      if (k % 2000 == 0) begin
        settle();
        noise_floor  = ($urandom % 3 == 0) ? 32'd0 : ($urandom % 2) ? 32'($urandom % 4096) :
            32'($urandom) >> ($urandom % 32);
        sample_style = $urandom % 4;
      end
      step(1'b1, 1'b1);
    end
    settle();
    finish_test("random samples, closes and copies on four cells");
  endtask

  task automatic t_alpha_and_floor();
    for (int alpha = 0; alpha < 16; alpha++) begin
      for (int f = 0; f < 3; f++) begin
        settle();
        noise_floor = (f == 0) ? 32'd0 : (f == 1) ? 32'd1 : 32'd5000;
        for (int c = 0; c < CELLS; c++) begin
          settings_t s = random_settings();
          s.enable = 1'b0;
          take_now(c, s);
          s.enable = 1'b1;
          s.alpha = 4'(alpha);
          s.noise_init = (c == 0) ? 32'd1 : (c == 1) ? 32'hFFFF_FFFF : 32'($urandom);
          take_now(c, s);
        end
        sample_style = f == 2 ? 1 : $urandom % 4;
        for (int k = 0; k < 300; k++) step(1'b1, 1'b0);
      end
    end
    settle();
    finish_test("every alpha, with floors of 0, 1 and 5000");
  endtask

  task automatic t_extreme_samples();
    settle();
    noise_floor = 32'd1;
    for (int c = 0; c < CELLS; c++) begin
      settings_t s = random_settings();
      s.enable = 1'b0;
      take_now(c, s);
      s.enable = 1'b1;
      s.alpha = 4'(c);
      s.noise_init = 32'hFFFF_FFF0;
      take_now(c, s);
    end
    sample_style = 2;
    for (int k = 0; k < 3000; k++) step(1'b1, 1'b0);
    settle();
    // Beyond the estimator's range: one sample of 2^35 - 1, so the
    // measured variance reaches the 2^32 - 1 limit.
    for (int c = 0; c < CELLS; c++) begin
      @(negedge clk);
      apply_copies();
      commit_take = '0;
      noise_valid = 1'b1;
      noise_close = 1'b1;
      noise_cell  = 2'(c);
      noise_sum   = {35{1'b1}};
      noise_count = 3'd1;
      model_sample(c, (longint'(1) << 35) - 1, 1);
      close_open[c] = 1'b1;
      model_close(c);
    end
    settle();
    if (saturated_closes == 0) fail("the 2^32 - 1 limit of the measured variance never reached");
    finish_test("samples at their largest and the measured variance limit");
  endtask

  task automatic t_zero_count();
    sample_rate = 1000000;
    for (int k = 0; k < 2000; k++) step(1'b1, 1'b1);
    sample_rate = 2;
    settle();
    if (zero_closes == 0) fail("no close with zero samples");
    finish_test("closes without samples");
  endtask

  // every e from 0 to 40 by choosing X and sigma2, and the M = 65535 corner
  task automatic t_scale_sweep();
    settle();
    noise_floor = 32'd1;
    for (int e = 0; e <= 40; e++) begin
      for (int v = 0; v < 4; v++) begin
        int c = (e + v) % CELLS;
        settings_t s = random_settings();
        longint sigma2;
        s.enable = 1'b0;
        take_now(c, s);
        if (e >= 8) begin
          s.llr_scale = (v == 0) ? 16'd1 : 16'(1 << (v * 4 - 1));
          sigma2 = (longint'(1) << (e - 8)) * longint'(s.llr_scale);
          if (v == 3) sigma2 = sigma2 - 1;
        end else begin
          s.llr_scale = 16'(1 << (8 - e));
          sigma2 = 1;
        end
        if (sigma2 > SIGMA_MAX) sigma2 = SIGMA_MAX;
        if (sigma2 < 1) sigma2 = 1;
        s.enable = 1'b1;
        s.noise_init = 32'(sigma2);
        take_now(c, s);
        settle();
      end
    end
    for (int c = 0; c < CELLS; c++) begin
      settings_t s = random_settings();
      s.enable = 1'b0;
      take_now(c, s);
      s.enable = 1'b1;
      s.noise_init = 32'd1;
      s.llr_scale = (c == 0) ? 16'hFFFF : (c == 1) ? 16'd0 : (c == 2) ? 16'd256 : 16'd255;
      take_now(c, s);
      settle();
    end
    for (int e = 0; e <= 40; e++) if (!shift_seen[e]) fail($sformatf("e = %0d never reached", e));
    finish_test("every reachable e and the extreme LLR_SCALE values");
  endtask

  // copies at the highest rate the register bus allows, with closes
  task automatic t_take_burst();
    settle();
    take_rate = 1;
    take_spacing = 2;
    close_rate = 6;
    for (int k = 0; k < 3000; k++) step(1'b1, 1'b1);
    take_rate  = 40;
    close_rate = 20;
    settle();
    finish_test("copies every second cycle with closes");
  endtask

  // a close and a copy of the same cell in the same and adjacent cycles
  task automatic t_close_take_race();
    for (int offset = -3; offset <= 3; offset++) begin
      for (int c = 0; c < CELLS; c++) begin
        settings_t s;
        settle();
        s = random_settings();
        s.enable = 1'b0;
        take_now(c, s);
        settle();
        for (int k = 0; k < 40; k++) begin
          @(negedge clk);
          apply_copies();
          commit_take = '0;
          noise_close = 1'b0;
          noise_valid = 1'b1;
          noise_cell  = 2'(c);
          noise_sum   = 35'($urandom);
          noise_count = 3'd4;
          model_sample(c, longint'(noise_sum), 4);
        end
        s = random_settings();
        s.enable = 1'b1;
        for (int k = -3; k <= 3; k++) begin
          @(negedge clk);
          apply_copies();
          commit_take = '0;
          noise_close = 1'b0;
          noise_valid = 1'b1;
          noise_cell  = 2'(c);
          noise_sum   = 35'($urandom);
          noise_count = 3'd2;
          model_sample(c, longint'(noise_sum), 2);
          if (k == 0) begin
            noise_close   = 1'b1;
            close_open[c] = 1'b1;
            model_close(c);
          end
          if (k == offset) begin
            shadow[c] = s;
            commit_take[c] = 1'b1;
            take_next[c] = 1'b1;
            last_take[c] = cycle;
            model_take(c);
          end
        end
      end
    end
    settle();
    finish_test("close and enabling copy of one cell three cycles apart or closer");
  endtask

  // requests of all four cells in the same or consecutive cycles
  task automatic t_all_cells();
    for (int round = 0; round < 200; round++) begin
      settle();
      @(negedge clk);
      apply_copies();
      noise_valid = 1'b0;
      noise_close = 1'b0;
      commit_take = '0;
      for (int c = 0; c < CELLS; c++) begin
        shadow[c] = random_settings();
        commit_take[c] = 1'b1;
        take_next[c] = 1'b1;
        last_take[c] = cycle;
        model_take(c);
      end
      for (int c = 0; c < CELLS; c++) begin
        @(negedge clk);
        apply_copies();
        commit_take = '0;
        noise_valid = 1'b1;
        noise_cell  = 2'(c);
        noise_sum   = 35'($urandom);
        noise_count = 3'd3;
        model_sample(c, longint'(noise_sum), 3);
        noise_close   = 1'b1;
        close_open[c] = 1'b1;
        model_close(c);
      end
    end
    settle();
    finish_test("copies of four cells in one cycle, then closes in four cycles");
  endtask

  task automatic t_coverage();
    for (int a = 0; a < 16; a++) if (!alpha_seen[a]) fail($sformatf("alpha %0d never used", a));
    if (floor_events == 0) fail("the floor never clamped");
    if (enabling_takes == 0 || plain_takes == 0) fail("enabling or plain copies missing");
    finish_test("coverage of alpha, floor and copy kinds");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n       = 1'b0;
    noise_valid = 1'b0;
    noise_cell  = 2'd0;
    noise_sum   = '0;
    noise_count = '0;
    noise_close = 1'b0;
    noise_floor = 32'd1;
    commit_take = '0;
    cell_active = '0;
    for (int c = 0; c < CELLS; c++) begin
      active[c] = '{
          enable: 1'b0,
          antennas: 2'd0,
          alpha: 4'd0,
          llr_scale: 16'd0,
          noise_init: 32'd0
      };
      shadow[c] = active[c];
      take_next[c] = 1'b0;
      m_sum[c] = 0;
      m_count[c] = 0;
      m_sigma2[c] = 0;
      answered[c] = 0;
      last_take[c] = -100;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    t_reset_values();
    t_random_mix(30000);
    t_alpha_and_floor();
    t_extreme_samples();
    t_zero_count();
    t_scale_sweep();
    t_take_burst();
    t_close_take_race();
    t_all_cells();
    t_coverage();

    $display("worst close answer %0d cycles (deadline %0d), worst copy answer %0d (deadline %0d)",
             worst_close_all, CLOSE_DEADLINE, worst_take_all, TAKE_DEADLINE);
    $display("floor events %0d, enabling copies %0d, other copies %0d, most open requests %0d",
             floor_events, enabling_takes, plain_takes, max_owed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ceq_noise unit tests failed");
    $finish;
  end

  // cycle watchdog
  initial begin
    #20_000_000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
