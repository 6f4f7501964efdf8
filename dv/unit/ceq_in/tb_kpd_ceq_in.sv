// Unit testbench of kpd_ceq_in with a reference model of the input rules
`include "kpd_ceq_defs.vh"

module tb_kpd_ceq_in;

  localparam int CELLS = `KPD_CEQ_CELLS;
  localparam int DESC_W = `KPD_CEQ_DESC_W;
  localparam int CFG_W = `KPD_CEQ_CELL_CFG_W;
  localparam int NPRB = `KPD_CEQ_NPRB;
  localparam int DATA_W = `KPD_CEQ_RE_TDATA_W;
  localparam int CREDITS = `KPD_CEQ_FIFO_DEPTH;
  // Dropped beats return their credits from the framing stage, four cycles
  // after the model returns them, so the DUT's counter may trail by this much.
  localparam int CREDIT_SLACK = 12;
  // cycles from the closing beat leaving the input register to the run's last token
  localparam int LATENCY_MAX = 16;
  localparam longint WATCHDOG = 2_000_000;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   tvalid = 1'b0;
  wire                    tready;
  logic [     DATA_W-1:0] tdata = '0;
  logic [           28:0] tuser = '0;
  logic                   tlast = 1'b0;
  logic                   ctrl_enable = 1'b0;
  logic [CELLS*CFG_W-1:0] cell_act = '0;
  logic [  48*DESC_W-1:0] desc_act = '0;
  logic [      CELLS-1:0] commit_pending = '0;
  wire  [      CELLS-1:0] commit_take;
  logic [      CELLS-1:0] update_done = '0;
  logic [   CELLS*16-1:0] scale_mant = '0;
  logic [    CELLS*6-1:0] scale_shift = '0;
  logic [            7:0] credit_return = '0;
  wire                    grp_valid;
  wire                    grp_marker;
  wire                    grp_zero_valid;
  wire  [            1:0] grp_cell;
  wire  [            6:0] grp_slot;
  wire  [            3:0] grp_symbol;
  wire  [            8:0] grp_prb;
  wire  [            1:0] grp_group;
  wire  [     DATA_W-1:0] grp_data;
  wire                    grp_run_start;
  wire                    grp_unit_start;
  wire                    grp_unit_end;
  wire                    grp_run_end;
  wire                    grp_adjacent;
  wire                    grp_tlast;
  wire  [            1:0] grp_antennas;
  wire  [            1:0] grp_width;
  wire  [            1:0] grp_credit;
  wire  [           15:0] grp_scale_mant;
  wire  [            5:0] grp_scale_shift;
  wire                    dmrs_req_valid;
  wire  [            6:0] dmrs_req_slot;
  wire  [            3:0] dmrs_req_symbol;
  wire  [           15:0] dmrs_req_nid;
  wire  [           12:0] dmrs_req_rb;
  wire  [      CELLS-1:0] ev_dropped;
  wire  [      CELLS-1:0] ev_framing;
  wire  [      CELLS-1:0] ev_overlap;
  wire  [      CELLS-1:0] run_open;
  wire  [      CELLS-1:0] update_pending;

  always #5 clk = ~clk;

  kpd_ceq_in dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_re_tvalid(tvalid),
      .s_axis_re_tready(tready),
      .s_axis_re_tdata (tdata),
      .s_axis_re_tuser (tuser),
      .s_axis_re_tlast (tlast),
      .ctrl_enable     (ctrl_enable),
      .cell_active     (cell_act),
      .desc_active     (desc_act),
      .commit_pending  (commit_pending),
      .commit_take     (commit_take),
      .update_done     (update_done),
      .scale_mant      (scale_mant),
      .scale_shift     (scale_shift),
      .credit_return   (credit_return),
      .grp_valid       (grp_valid),
      .grp_marker      (grp_marker),
      .grp_zero_valid  (grp_zero_valid),
      .grp_cell        (grp_cell),
      .grp_slot        (grp_slot),
      .grp_symbol      (grp_symbol),
      .grp_prb         (grp_prb),
      .grp_group       (grp_group),
      .grp_data        (grp_data),
      .grp_run_start   (grp_run_start),
      .grp_unit_start  (grp_unit_start),
      .grp_unit_end    (grp_unit_end),
      .grp_run_end     (grp_run_end),
      .grp_adjacent    (grp_adjacent),
      .grp_tlast       (grp_tlast),
      .grp_antennas    (grp_antennas),
      .grp_width       (grp_width),
      .grp_credit      (grp_credit),
      .grp_scale_mant  (grp_scale_mant),
      .grp_scale_shift (grp_scale_shift),
      .dmrs_req_valid  (dmrs_req_valid),
      .dmrs_req_slot   (dmrs_req_slot),
      .dmrs_req_symbol (dmrs_req_symbol),
      .dmrs_req_nid    (dmrs_req_nid),
      .dmrs_req_rb     (dmrs_req_rb),
      .ev_dropped      (ev_dropped),
      .ev_framing      (ev_framing),
      .ev_overlap      (ev_overlap),
      .run_open        (run_open),
      .update_pending  (update_pending)
  );

  // ---------------------------------------------------------------------
  // bookkeeping
  // ---------------------------------------------------------------------
  longint cycle = 0;
  int     errors = 0;
  int     passed = 0;
  int     failed = 0;
  string  first_error = "";

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    if (errors < 5) $display("  [%0d] %s", cycle, msg);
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

  // ---------------------------------------------------------------------
  // stream, configuration, packer and noise tracker around the DUT
  // ---------------------------------------------------------------------
  typedef struct {
    bit [1:0]        cell_no;
    bit [6:0]        slot;
    bit [3:0]        symbol;
    bit [3:0]        coreset;
    bit [8:0]        prb;
    bit [1:0]        group;
    bit              run_end;
    bit              tlast;
    bit [DATA_W-1:0] data;
  } beat_t;

  beat_t                    stim_q              [    $];
  beat_t                    cur_beat;
  bit                       presenting = 1'b0;
  int                       gap_percent = 20;

  logic   [CELLS*CFG_W-1:0] cell_shadow = '0;
  logic   [  48*DESC_W-1:0] desc_shadow = '0;
  bit     [      CELLS-1:0] take_seen = '0;

  int                       held_credit = 0;
  bit                       hold_credits = 1'b0;
  int                       noise_min = 1;
  int                       noise_max = 12;
  longint                   due_q               [CELLS] [$];
  longint                   last_due            [CELLS];
  // percent of cycles in which a cell's scale moves without an update
  int                       scale_churn = 5;
  // percent of cycles in which CTRL.ENABLE flips
  int                       enable_churn = 0;

  function automatic bit [DATA_W-1:0] random_data();
    bit [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 32; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  function automatic void schedule_done(int c);
    longint due = cycle + longint'($urandom_range(noise_max, noise_min));
    if (due_q[c].size() != 0 && due <= last_due[c]) due = last_due[c] + 1;
    due_q[c].push_back(due);
    last_due[c] = due;
  endfunction

  task automatic drive_cycle();
    int amount;
    if (!rst_n) begin
      tvalid        = 1'b0;
      presenting    = 1'b0;
      credit_return = '0;
      update_done   = '0;
      scale_mant    = '0;
      scale_shift   = '0;
      return;
    end

    // COMMIT copies taken in the previous cycle
    for (int c = 0; c < CELLS; c++) begin
      if (take_seen[c]) begin
        cell_act[c*CFG_W+:CFG_W] = cell_shadow[c*CFG_W+:CFG_W];
        desc_act[c*12*DESC_W+:12*DESC_W] = desc_shadow[c*12*DESC_W+:12*DESC_W];
        commit_pending[c] = 1'b0;
      end
    end

    if (enable_churn != 0 && $urandom_range(99) < enable_churn) ctrl_enable = !ctrl_enable;

    // beats, with gaps
    if (!presenting && stim_q.size() != 0 && $urandom_range(99) >= gap_percent) begin
      cur_beat   = stim_q.pop_front();
      presenting = 1'b1;
    end
    tvalid = presenting;
    if (presenting) begin
      tdata = cur_beat.data;
      tuser = {
        1'b0,
        cur_beat.run_end,
        cur_beat.group,
        cur_beat.prb,
        cur_beat.coreset,
        cur_beat.symbol,
        cur_beat.slot,
        cur_beat.cell_no
      };
      tlast = cur_beat.tlast;
    end else begin
      tdata = random_data();
      tuser = 29'($urandom);
      tlast = 1'($urandom);
    end

    // packer credit returns
    amount = 0;
    if (!hold_credits && held_credit != 0 && $urandom_range(99) < 70) begin
      if ($urandom_range(9) == 0) amount = (held_credit > 255) ? 255 : held_credit;
      else amount = $urandom_range((held_credit > 6) ? 6 : held_credit, 1);
    end
    credit_return = 8'(amount);
    held_credit -= amount;

    // noise tracker answers, with the new scale in the cycle of the answer
    for (int c = 0; c < CELLS; c++) begin
      update_done[c] = 1'b0;
      if (due_q[c].size() != 0 && due_q[c][0] == cycle) begin
        void'(due_q[c].pop_front());
        update_done[c] = 1'b1;
      end
      if (update_done[c] || $urandom_range(99) < scale_churn) begin
        scale_mant[16*c+:16] = 16'($urandom);
        scale_shift[6*c+:6]  = 6'($urandom_range(47));
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // reference model
  // ---------------------------------------------------------------------
  typedef struct {
    bit              marker;
    bit              zero_valid;
    bit [1:0]        cell_no;
    bit [6:0]        slot;
    bit [3:0]        symbol;
    bit [8:0]        prb;
    bit [1:0]        group;
    bit [DATA_W-1:0] data;
    bit              run_start;
    bit              unit_start;
    bit              unit_end;
    bit              run_end;
    bit              adjacent;
    bit              tlast;
    bit [1:0]        antennas;
    bit [1:0]        width;
    bit [1:0]        credit;
    bit              req_valid;
    bit [15:0]       nid;
    bit [12:0]       rb;
    bit [15:0]       scale_mant;
    bit [5:0]        scale_shift;
    bit [21:0]       live_scale;
    longint          close_cycle;
    longint          seen_cycle;
  } token_t;

  // enable is CTRL.ENABLE in the cycle after the take, kept whether it has
  // stayed set since then
  typedef struct {
    beat_t  beat;
    longint taken;
    bit     first;
    bit     enable;
    bit     kept;
  } taken_t;

  typedef struct {
    int              prb;
    bit [DATA_W-1:0] data0;
    bit [DATA_W-1:0] data1;
    bit [DATA_W-1:0] data2;
    bit              tlast;
    bit [12:0]       rb;
  } released_t;

  // stream level
  bit                     st_open;
  bit        [       1:0] st_cell;
  bit        [       6:0] st_slot;
  bit        [       3:0] st_symbol;
  bit        [       3:0] st_coreset;
  taken_t                 taken_q             [    $];

  // per cell
  bit                     had_run             [CELLS];
  bit        [       6:0] prev_slot           [CELLS];
  int                     requests            [CELLS];
  bit        [  NPRB-1:0] bitmap              [CELLS];
  bit        [       6:0] map_slot            [CELLS];
  bit        [       3:0] map_symbol          [CELLS];
  int                     exp_dropped         [CELLS];
  int                     exp_framing         [CELLS];
  int                     exp_overlap         [CELLS];
  int                     got_dropped         [CELLS];
  int                     got_framing         [CELLS];
  int                     got_overlap         [CELLS];
  int                     model_credit;

  // run in progress
  bit                     m_open;
  bit                     m_dropped;
  bit                     m_broken;
  bit        [       1:0] m_cell;
  bit        [       6:0] m_slot;
  bit        [       3:0] m_symbol;
  bit        [       3:0] m_coreset;
  bit                     m_ref;
  bit                     m_gran;
  bit        [       1:0] m_width;
  int                     m_bundle_w;
  bit        [      15:0] m_nid;
  int                     m_bwp;
  int                     m_first;
  bit        [      44:0] m_map;
  bit        [       1:0] m_antennas;
  bit        [      15:0] m_scale_mant;
  bit        [       5:0] m_scale_shift;
  bit                     m_prog;
  int                     m_prog_prb;
  int                     m_prog_group;
  bit        [DATA_W-1:0] m_prog_data0;
  bit        [DATA_W-1:0] m_prog_data1;
  bit                     m_prev;
  int                     m_prev_prb;
  released_t              m_released          [    $];

  token_t                 exp_q               [    $];
  token_t                 dut_q               [    $];
  int                     tokens_checked = 0;
  int                     markers_checked = 0;
  int                     max_latency = 0;
  int                     waits_seen = 0;
  int                     credit_stalls = 0;
  int                     takes_seen = 0;
  int                     ring_max = 0;
  int                     bundle_ends = 0;
  int                     queue_max = 0;
  int                     scale_moved = 0;
  int                     enable_moves = 0;
  // grp_valid is a register, so it may still be high in the first reset cycle
  int                     reset_cycles = 0;

  function automatic void model_reset();
    st_open = 1'b0;
    taken_q.delete();
    for (int c = 0; c < CELLS; c++) begin
      had_run[c]    = 1'b0;
      prev_slot[c]  = '0;
      requests[c]   = 0;
      bitmap[c]     = '0;
      map_slot[c]   = '0;
      map_symbol[c] = '0;
      due_q[c].delete();
    end
    for (int c = 0; c < CELLS; c++) begin
      exp_dropped[c] = 0;
      exp_framing[c] = 0;
      exp_overlap[c] = 0;
      got_dropped[c] = 0;
      got_framing[c] = 0;
      got_overlap[c] = 0;
    end
    model_credit = CREDITS;
    m_open       = 1'b0;
    m_released.delete();
    exp_q.delete();
    dut_q.delete();
    held_credit = 0;
  endfunction

  function automatic bit cell_enabled(int c);
    return cell_act[c*CFG_W+`KPD_CEQ_C_ENABLE];
  endfunction

  function automatic int bundle_width(bit [1:0] bundle_code, bit [1:0] duration_code);
    int l = (bundle_code == 0) ? 2 : (bundle_code == 1) ? 3 : 6;
    int d = (duration_code == 0) ? 1 : int'(duration_code);
    return (l % d == 0) ? l / d : 1;
  endfunction

  function automatic bit member(int prb);
    if (prb < m_first || prb >= NPRB) return 1'b0;
    if ((prb - m_first) / 6 >= 45) return 1'b0;
    return m_map[(prb-m_first)/6];
  endfunction

  function automatic void close_run(longint close_cycle);
    int last = m_released.size() - 1;
    for (int i = 0; i <= last; i++) begin
      bit unit_start = (i == 0) || (m_released[i].prb != m_released[i-1].prb + 1) ||
          (m_gran == 1'b0 && (m_released[i].prb - m_first) % m_bundle_w == 0);
      bit next_start = (i == last) || (m_released[i+1].prb != m_released[i].prb + 1) ||
          (m_gran == 1'b0 && (m_released[i+1].prb - m_first) % m_bundle_w == 0);
      for (int g = 0; g < 3; g++) begin
        token_t token;
        token = '{default: '0};
        token.cell_no = m_cell;
        token.slot = m_slot;
        token.symbol = m_symbol;
        token.prb = 9'(m_released[i].prb);
        token.group = 2'(g);
        token.data       = (g == 0) ? m_released[i].data0 :
            (g == 1) ? m_released[i].data1 : m_released[i].data2;
        token.run_start = (g == 0) && (i == 0);
        token.unit_start = (g == 0) && unit_start;
        token.unit_end = (g == 2) && next_start;
        token.run_end = (g == 2) && (i == last);
        token.adjacent = (g == 2) && (i != last) && (m_released[i+1].prb == m_released[i].prb + 1);
        token.tlast = (g == 2) && m_released[i].tlast;
        token.antennas = m_antennas;
        token.width = m_width;
        token.credit = token.tlast ? 2'd2 : 2'd1;
        token.req_valid = (g == 0);
        token.nid = (g == 0) ? m_nid : 16'd0;
        token.rb = (g == 0) ? m_released[i].rb : 13'd0;
        token.scale_mant = m_scale_mant;
        token.scale_shift = m_scale_shift;
        token.close_cycle = (g == 2 && i == last) ? close_cycle : -1;
        exp_q.push_back(token);
      end
    end
    m_released.delete();
    m_open = 1'b0;
  endfunction

  // one beat at the cycle it leaves the input register, with the run's CTRL.ENABLE
  function automatic void process(beat_t b, bit run_enable, longint now);
    bit [DESC_W-1:0] desc;
    bit delivered = 1'b0;
    bit close = b.run_end | b.tlast;
    bit              key_same = m_open && b.cell_no == m_cell && b.slot == m_slot &&
        b.symbol == m_symbol && b.coreset == m_coreset;

    // key change
    if (m_open && !key_same) begin
      if (!m_dropped && !m_broken) begin
        exp_framing[m_cell]++;
        if (m_prog) model_credit += m_prog_group + 1;
      end
      close_run(-1);
    end

    // first beat
    if (!m_open) begin
      if (map_slot[b.cell_no] != b.slot || map_symbol[b.cell_no] != b.symbol)
        bitmap[b.cell_no] = '0;
      map_slot[b.cell_no] = b.slot;
      map_symbol[b.cell_no] = b.symbol;
      desc = (b.coreset < 12) ? desc_act[(12*b.cell_no+b.coreset)*DESC_W+:DESC_W] : '0;
      m_dropped = !(run_enable && cell_enabled(b.cell_no) && desc[`KPD_CEQ_D_VALID]);
      if (m_dropped) exp_dropped[b.cell_no]++;
      m_open        = 1'b1;
      m_broken      = 1'b0;
      m_cell        = b.cell_no;
      m_slot        = b.slot;
      m_symbol      = b.symbol;
      m_coreset     = b.coreset;
      m_ref         = desc[`KPD_CEQ_D_REF];
      m_gran        = desc[`KPD_CEQ_D_GRAN];
      m_width       = desc[`KPD_CEQ_D_WIDTH];
      m_bundle_w    = bundle_width(desc[`KPD_CEQ_D_BUNDLE], desc[`KPD_CEQ_D_DUR]);
      m_nid         = desc[`KPD_CEQ_D_NID];
      m_bwp         = int'(desc[`KPD_CEQ_D_BWP_START]);
      m_first       = int'(desc[`KPD_CEQ_D_FIRST_PRB]);
      m_map         = desc[`KPD_CEQ_D_BITMAP];
      m_antennas    = cell_act[b.cell_no*CFG_W+1+:2];
      // the scale in force once every earlier request of the cell is answered
      m_scale_mant  = scale_mant[16*b.cell_no+:16];
      m_scale_shift = scale_shift[6*b.cell_no+:6];
      m_prog        = 1'b0;
      m_prev        = 1'b0;
      m_released.delete();
    end

    // framing
    if (m_dropped || m_broken) begin
      if (!b.tlast) model_credit += 1;
    end else begin
      bit ok;
      if (!m_prog) ok = (b.group == 0) && (!m_prev || b.prb > m_prev_prb);
      else ok = (b.group == m_prog_group + 1) && (b.prb == m_prog_prb);
      if (!member(b.prb)) ok = 1'b0;
      if (close && b.group != 2) ok = 1'b0;
      if (!ok) begin
        exp_framing[b.cell_no]++;
        m_broken = 1'b1;
        if (m_prog) model_credit += m_prog_group + 1;
        if (!b.tlast) model_credit += 1;
        m_prog = 1'b0;
      end else if (b.group != 2) begin
        m_prog       = 1'b1;
        m_prog_prb   = b.prb;
        m_prog_group = b.group;
        if (b.group == 0) m_prog_data0 = b.data;
        else m_prog_data1 = b.data;
      end else begin
        m_prog     = 1'b0;
        m_prev     = 1'b1;
        m_prev_prb = b.prb;
        if (bitmap[b.cell_no][b.prb]) begin
          exp_overlap[b.cell_no]++;
          model_credit += b.tlast ? 2 : 3;
        end else begin
          released_t entry;
          bitmap[b.cell_no][b.prb] = 1'b1;
          entry.prb   = b.prb;
          entry.data0 = m_prog_data0;
          entry.data1 = m_prog_data1;
          entry.data2 = b.data;
          entry.tlast = b.tlast;
          entry.rb    = m_ref ? 13'(b.prb - m_first) : 13'(m_bwp + b.prb);
          m_released.push_back(entry);
          delivered = 1'b1;
        end
      end
    end

    if (close) close_run(now);

    // symbol close
    if (b.tlast) begin
      if (!delivered) begin
        token_t token;
        int     lowest = -1;
        for (int p = NPRB - 1; p >= 0; p--) if (!bitmap[b.cell_no][p]) lowest = p;
        token             = '{default: '0};
        token.marker      = 1'b1;
        token.zero_valid  = lowest >= 0;
        token.cell_no     = b.cell_no;
        token.slot        = b.slot;
        token.symbol      = b.symbol;
        token.prb         = (lowest >= 0) ? 9'(lowest) : 9'd0;
        token.tlast       = 1'b1;
        token.credit      = 2'd2;
        token.close_cycle = now;
        exp_q.push_back(token);
      end
      bitmap[b.cell_no] = '0;
    end
  endfunction

  function automatic void compare_tokens();
    while (exp_q.size() != 0 && dut_q.size() != 0) begin
      token_t want = exp_q.pop_front();
      token_t got = dut_q.pop_front();
      string where = $sformatf(
          "token %0d (cell %0d prb %0d group %0d marker %0d)",
          tokens_checked,
          want.cell_no,
          want.prb,
          want.group,
          want.marker
      );
      if (want.unit_end && want.adjacent) bundle_ends++;
      check(got.marker == want.marker, {where, ": marker"});
      check(got.cell_no == want.cell_no && got.slot == want.slot && got.symbol == want.symbol,
            $sformatf(
            "%s: location cell %0d slot %0d symbol %0d", where, got.cell_no, got.slot, got.symbol));
      check(got.zero_valid == want.zero_valid, {where, ": zero_valid"});
      check(got.prb == want.prb, $sformatf("%s: prb %0d", where, got.prb));
      check(got.tlast == want.tlast, {where, ": tlast"});
      check(got.credit == want.credit, $sformatf("%s: credit %0d", where, got.credit));
      check(got.req_valid == want.req_valid, {where, ": DMRS request valid"});
      check(got.scale_mant == want.scale_mant && got.scale_shift == want.scale_shift, $sformatf(
            "%s: scale %0d, %0d want %0d, %0d",
            where,
            got.scale_mant,
            got.scale_shift,
            want.scale_mant,
            want.scale_shift
            ));
      if (!want.marker && {want.scale_mant, want.scale_shift} != got.live_scale) scale_moved++;
      if (!want.marker) begin
        check(got.group == want.group, $sformatf("%s: group %0d", where, got.group));
        check(got.data == want.data, {where, ": data"});
        check(got.run_start == want.run_start, {where, ": run_start"});
        check(got.unit_start == want.unit_start, {where, ": unit_start"});
        check(got.unit_end == want.unit_end, {where, ": unit_end"});
        check(got.run_end == want.run_end, {where, ": run_end"});
        check(got.adjacent == want.adjacent, {where, ": adjacent"});
        check(got.antennas == want.antennas && got.width == want.width, {
              where, ": antennas or width"});
        if (want.req_valid) begin
          check(got.nid == want.nid, $sformatf("%s: nid %0h", where, got.nid));
          check(got.rb == want.rb, $sformatf("%s: rb %0d want %0d", where, got.rb, want.rb));
        end
      end else begin
        markers_checked++;
        check(!got.run_start && !got.unit_start && !got.unit_end && !got.run_end && !got.adjacent, {
              where, ": marker with run flags"});
      end
      if (want.close_cycle >= 0) begin
        int latency = int'(got.seen_cycle - want.close_cycle);
        if (latency > max_latency) max_latency = latency;
        check(latency <= LATENCY_MAX, $sformatf("%s: %0d cycles after the close", where, latency));
      end
      tokens_checked++;
    end
  endfunction

  // one cycle, sampled just before the clock edge
  task automatic sample_cycle();
    bit [CELLS-1:0] take;
    bit [CELLS-1:0] tlast_done;
    bit             waiting;
    bit             handshake;

    if (!rst_n) begin
      model_reset();
      check(!tready, "tready high in reset");
      if (reset_cycles != 0) check(!grp_valid && !dmrs_req_valid, "token during reset");
      reset_cycles++;
      return;
    end
    reset_cycles = 0;

    // status from the state at the start of the cycle
    for (int c = 0; c < CELLS; c++) begin
      check(update_pending[c] == (requests[c] != 0), $sformatf(
            "update_pending[%0d] %0d with %0d requests", c, update_pending[c], requests[c]));
      check(run_open[c] == (st_open && st_cell == c), $sformatf("run_open[%0d]", c));
    end

    // A write that completes in the cycle of the take comes before the take,
    // so a run sees CTRL.ENABLE as it is in the next cycle. A clear after that
    // does not drop the run, but it forgets the run as the cell's previous run.
    if (taken_q.size() != 0) begin
      if (taken_q[0].taken == cycle - 1) begin
        taken_q[0].enable = ctrl_enable;
        taken_q[0].kept   = ctrl_enable;
      end else begin
        taken_q[0].kept = taken_q[0].kept && ctrl_enable;
        if (taken_q[0].first && ctrl_enable != taken_q[0].enable) enable_moves++;
      end
    end

    // COMMIT copies
    check(taken_q.size() <= 1, "a beat taken while another waits");
    for (int c = 0; c < CELLS; c++) take[c] = commit_pending[c] && !had_run[c];
    if (taken_q.size() != 0) begin
      taken_t head = taken_q[0];
      if (head.taken == cycle - 1 && head.first && commit_pending[head.beat.cell_no] &&
          had_run[head.beat.cell_no] && prev_slot[head.beat.cell_no] != head.beat.slot) begin
        take[head.beat.cell_no] = 1'b1;
      end
    end
    check(commit_take == take, $sformatf("commit_take %b want %b", commit_take, take));
    take_seen = commit_take;
    for (int c = 0; c < CELLS; c++) if (commit_take[c]) takes_seen++;

    // the beat in the input register
    waiting    = 1'b0;
    tlast_done = '0;
    if (taken_q.size() != 0) begin
      taken_t head = taken_q[0];
      int     c = head.beat.cell_no;
      waiting = head.first && (requests[c] != 0 || take[c]);
      if (waiting) waits_seen++;
    end

    // tready causes
    if (waiting) check(!tready, "tready high while a first beat waits");
    else if (model_credit < 2)
      check(!tready, $sformatf("tready high with %0d credits", model_credit));
    else if (model_credit >= 2 + CREDIT_SLACK) check(tready, "tready low without a cause");
    if (!tready && !waiting && tvalid) credit_stalls++;

    if (taken_q.size() != 0 && !waiting) begin
      taken_t head = taken_q.pop_front();
      int     c = head.beat.cell_no;
      if (head.first && head.kept && cell_enabled(c)) begin
        had_run[c]   = 1'b1;
        prev_slot[c] = head.beat.slot;
      end
      process(head.beat, head.enable, cycle);
      if (head.beat.tlast) tlast_done[c] = 1'b1;
    end

    for (int c = 0; c < CELLS; c++) begin
      if (!ctrl_enable || !cell_enabled(c)) had_run[c] = 1'b0;
      requests[c] += int'(take[c]) + int'(tlast_done[c]) - int'(update_done[c]);
      check(requests[c] >= 0, $sformatf("update_done[%0d] without a request", c));
    end

    // handshake
    handshake = tvalid && tready;
    if (handshake) begin
      taken_t entry;
      bit same = st_open && cur_beat.cell_no == st_cell && cur_beat.slot == st_slot &&
          cur_beat.symbol == st_symbol && cur_beat.coreset == st_coreset;
      entry.beat   = cur_beat;
      entry.taken  = cycle;
      entry.first  = !same;
      entry.enable = 1'b0;
      entry.kept   = 1'b0;
      taken_q.push_back(entry);
      st_open    = !(cur_beat.run_end || cur_beat.tlast);
      st_cell    = cur_beat.cell_no;
      st_slot    = cur_beat.slot;
      st_symbol  = cur_beat.symbol;
      st_coreset = cur_beat.coreset;
      model_credit -= cur_beat.tlast ? 2 : 1;
      presenting = 1'b0;
    end
    model_credit += int'(credit_return);

    // tokens, DMRS requests and noise requests
    if (grp_valid) begin
      token_t token;
      token.marker      = grp_marker;
      token.zero_valid  = grp_zero_valid;
      token.cell_no     = grp_cell;
      token.slot        = grp_slot;
      token.symbol      = grp_symbol;
      token.prb         = grp_prb;
      token.group       = grp_group;
      token.data        = grp_data;
      token.run_start   = grp_run_start;
      token.unit_start  = grp_unit_start;
      token.unit_end    = grp_unit_end;
      token.run_end     = grp_run_end;
      token.adjacent    = grp_adjacent;
      token.tlast       = grp_tlast;
      token.antennas    = grp_antennas;
      token.width       = grp_width;
      token.credit      = grp_credit;
      token.req_valid   = dmrs_req_valid;
      token.nid         = dmrs_req_nid;
      token.rb          = dmrs_req_rb;
      token.scale_mant  = grp_scale_mant;
      token.scale_shift = grp_scale_shift;
      token.live_scale  = {scale_mant[16*grp_cell+:16], scale_shift[6*grp_cell+:6]};
      token.close_cycle = -1;
      token.seen_cycle  = cycle;
      if (dmrs_req_valid) begin
        check(dmrs_req_slot == grp_slot && dmrs_req_symbol == grp_symbol,
              "DMRS request slot or symbol");
      end
      dut_q.push_back(token);
      held_credit += int'(grp_credit);
      if (grp_tlast) schedule_done(grp_cell);
    end else begin
      check(!dmrs_req_valid, "DMRS request without a token");
    end
    for (int c = 0; c < CELLS; c++) if (commit_take[c]) schedule_done(c);

    // events never run ahead of the model
    for (int c = 0; c < CELLS; c++) begin
      got_dropped[c] += int'(ev_dropped[c]);
      got_framing[c] += int'(ev_framing[c]);
      got_overlap[c] += int'(ev_overlap[c]);
      check(got_dropped[c] <= exp_dropped[c], $sformatf("extra DROPPED event, cell %0d", c));
      check(got_framing[c] <= exp_framing[c], $sformatf("extra FRAMING event, cell %0d", c));
      check(got_overlap[c] <= exp_overlap[c], $sformatf("extra OVERLAP event, cell %0d", c));
    end

    // occupancy of the data ring and the release queue
    begin
      int ring_level = int'(5'(dut.u_out.wr_ptr_reg - dut.u_out.rd_ptr_reg));
      int queue_level = int'(4'(dut.u_frame.wr_ptr_reg - dut.u_frame.rd_ptr_reg));
      if (ring_level > ring_max) ring_max = ring_level;
      if (queue_level > queue_max) queue_max = queue_level;
    end

    compare_tokens();
  endtask


  // ---------------------------------------------------------------------
  // clocked drive and sample
  // ---------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      #1;
      drive_cycle();
      #6;
      sample_cycle();
      if (cycle > WATCHDOG) begin
        $display("FAIL watchdog: %0d cycles", cycle);
        $fatal(1, "kpd_ceq_in unit tests hung");
      end
    end
  end

  // ---------------------------------------------------------------------
  // stimulus helpers
  // ---------------------------------------------------------------------
  task automatic step(int count = 1);
    repeat (count) @(posedge clk);
    #2;
  endtask

  function automatic bit [DESC_W-1:0] make_desc(
      bit valid, bit ref_point, bit gran, bit [1:0] width, bit [1:0] duration, bit [1:0] bundle,
      bit [15:0] nid, bit [11:0] bwp, bit [8:0] first, bit [44:0] map);
    bit [DESC_W-1:0] desc = '0;
    desc[`KPD_CEQ_D_VALID]     = valid;
    desc[`KPD_CEQ_D_REF]       = ref_point;
    desc[`KPD_CEQ_D_GRAN]      = gran;
    desc[`KPD_CEQ_D_WIDTH]     = width;
    desc[`KPD_CEQ_D_DUR]       = duration;
    desc[`KPD_CEQ_D_BUNDLE]    = bundle;
    desc[`KPD_CEQ_D_NID]       = nid;
    desc[`KPD_CEQ_D_BWP_START] = bwp;
    desc[`KPD_CEQ_D_FIRST_PRB] = first;
    desc[`KPD_CEQ_D_BITMAP]    = map;
    return desc;
  endfunction

  function automatic void set_desc(int c, int k, bit [DESC_W-1:0] desc);
    desc_shadow[(12*c+k)*DESC_W+:DESC_W] = desc;
  endfunction

  function automatic void set_cell(int c, bit enable, bit [1:0] antennas);
    bit [CFG_W-1:0] word = {$urandom, $urandom};
    word[`KPD_CEQ_C_ENABLE] = enable;
    word[`KPD_CEQ_C_ANTENNAS] = antennas;
    cell_shadow[c*CFG_W+:CFG_W] = word;
  endfunction

  task automatic commit(int c);
    commit_pending[c] = 1'b1;
  endtask

  task automatic wait_commits();
    int guard = 0;
    while (commit_pending != 0 && guard < 2000) begin
      step();
      guard++;
    end
    check(commit_pending == 0, "COMMIT never taken");
  endtask

  task automatic send(int c, int slot, int symbol, int coreset, int prb, int group,
                      bit run_end = 1'b0, bit last = 1'b0);
    beat_t b;
    b.cell_no = 2'(c);
    b.slot    = 7'(slot);
    b.symbol  = 4'(symbol);
    b.coreset = 4'(coreset);
    b.prb     = 9'(prb);
    b.group   = 2'(group);
    b.run_end = run_end;
    b.tlast   = last;
    b.data    = random_data();
    stim_q.push_back(b);
  endtask

  task automatic send_prb(int c, int slot, int symbol, int coreset, int prb, bit run_end = 1'b0,
                          bit last = 1'b0);
    send(c, slot, symbol, coreset, prb, 0);
    send(c, slot, symbol, coreset, prb, 1);
    send(c, slot, symbol, coreset, prb, 2, run_end, last);
  endtask

  task automatic send_run(int c, int slot, int symbol, int coreset, int prbs[$], bit last = 1'b0,
                          bit run_end = 1'b1);
    foreach (prbs[i]) begin
      send_prb(c, slot, symbol, coreset, prbs[i], run_end && i == prbs.size() - 1,
               last && i == prbs.size() - 1);
    end
  endtask

  function automatic void span(ref int prbs[$], input int from, input int to);
    for (int p = from; p <= to; p++) prbs.push_back(p);
  endfunction

  task automatic wait_sent();
    int guard = 0;
    while ((stim_q.size() != 0 || presenting || taken_q.size() != 0) && guard < 200000) begin
      step();
      guard++;
    end
    check(guard < 200000, "stream never drained");
  endtask

  task automatic drain();
    int guard = 0;
    bit queues_empty;
    wait_sent();
    hold_credits = 1'b0;
    step(40);
    do begin
      queues_empty = 1'b1;
      for (int c = 0; c < CELLS; c++) if (due_q[c].size() != 0) queues_empty = 1'b0;
      step();
      guard++;
    end while ((held_credit != 0 || !queues_empty) && guard < 5000);
    step(4);
    check(exp_q.size() == 0, $sformatf("%0d expected tokens never came", exp_q.size()));
    check(dut_q.size() == 0, $sformatf("%0d tokens not expected", dut_q.size()));
    for (int c = 0; c < CELLS; c++) begin
      check(got_dropped[c] == exp_dropped[c], $sformatf(
            "cell %0d DROPPED %0d want %0d", c, got_dropped[c], exp_dropped[c]));
      check(got_framing[c] == exp_framing[c], $sformatf(
            "cell %0d FRAMING %0d want %0d", c, got_framing[c], exp_framing[c]));
      check(got_overlap[c] == exp_overlap[c], $sformatf(
            "cell %0d OVERLAP %0d want %0d", c, got_overlap[c], exp_overlap[c]));
      check(requests[c] == 0 && !update_pending[c], $sformatf("cell %0d update pending", c));
    end
    check(int'(dut.u_entry.credit_reg) == model_credit, $sformatf(
          "credit counter %0d want %0d", dut.u_entry.credit_reg, model_credit));
    if (!m_open) check(model_credit == CREDITS, "credits lost with no run open");
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    stim_q.delete();
    cell_act       = '0;
    desc_act       = '0;
    cell_shadow    = '0;
    desc_shadow    = '0;
    commit_pending = '0;
    ctrl_enable    = 1'b0;
    hold_credits   = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  // common settings: cell 0 and 1 enabled with a few CORESETs, cell 2
  // disabled, cell 3 enabled with one antenna
  task automatic setup();
    reset_dut();
    set_cell(0, 1'b1, `KPD_CEQ_ANT_2);
    set_cell(1, 1'b1, `KPD_CEQ_ANT_4);
    set_cell(2, 1'b0, `KPD_CEQ_ANT_4);
    set_cell(3, 1'b1, `KPD_CEQ_ANT_1);
    set_desc(0, 0, make_desc(1, 0, 0, 2'd1, 2'd1, 2'd2, 16'h1234, 12'd20, 9'd0, {45{1'b1}}));
    set_desc(0, 1, make_desc(1, 1, 1, 2'd3, 2'd3, 2'd0, 16'h0077, 12'd300, 9'd48, 45'h1FFF_FFFF_FFFB
             ));
    set_desc(0, 2, make_desc(0, 0, 0, 2'd0, 2'd1, 2'd2, 16'h0001, 12'd0, 9'd0, {45{1'b1}}));
    set_desc(0, 3, make_desc(1, 0, 1, 2'd2, 2'd2, 2'd1, 16'h4321, 12'd4095, 9'd270, 45'h1));
    set_desc(0, 5, make_desc(1, 0, 0, 2'd0, 2'd1, 2'd0, 16'hBEEF, 12'd7, 9'd100, {45{1'b1}}));
    set_desc(1, 0, make_desc(1, 0, 0, 2'd2, 2'd2, 2'd2, 16'h5555, 12'd1000, 9'd100, {45{1'b1}}));
    set_desc(1, 1, make_desc(1, 1, 0, 2'd1, 2'd0, 2'd1, 16'h6666, 12'd0, 9'd3, 45'h0F0F_0F0F_0F0F));
    set_desc(2, 0, make_desc(1, 0, 0, 2'd1, 2'd1, 2'd2, 16'h7777, 12'd0, 9'd0, {45{1'b1}}));
    set_desc(3, 0, make_desc(1, 0, 0, 2'd0, 2'd3, 2'd2, 16'h8888, 12'd50, 9'd10, {45{1'b1}}));
    ctrl_enable = 1'b1;
    for (int c = 0; c < CELLS; c++) commit(c);
    wait_commits();
    drain();
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  task automatic t_basic();
    int prbs[$];
    setup();
    span(prbs, 0, 7);
    send_run(0, 1, 0, 0, prbs);
    prbs = '{10, 11, 20};
    send_run(0, 1, 0, 0, prbs, 1'b1);
    prbs.delete();
    span(prbs, 100, 105);
    send_run(1, 1, 0, 0, prbs, 1'b1);
    prbs = '{48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 66, 67};
    send_run(0, 1, 1, 1, prbs, 1'b1);
    drain();
    finish_test("basic runs, both reference points");
  endtask

  task automatic t_dropped();
    int prbs[$] = '{3, 4, 5};
    setup();
    ctrl_enable = 1'b0;
    send_run(0, 2, 0, 0, prbs, 1'b1);
    wait_sent();
    ctrl_enable = 1'b1;
    send_run(2, 2, 0, 0, prbs, 1'b1);
    send_run(0, 2, 1, 2, prbs);
    send_run(0, 2, 1, 2, prbs, 1'b1);
    for (int cs = 12; cs < 16; cs++) send_run(1, 2, 0, cs, prbs, cs == 15);
    // a dropped run closed by a key change counts no framing error
    send(3, 2, 0, 2, 11, 0);
    send(3, 2, 0, 2, 11, 1);
    send_run(3, 2, 0, 0, prbs, 1'b1);
    drain();
    check(exp_dropped[0] == 3 && exp_dropped[1] == 4 && exp_dropped[2] == 1 && exp_dropped[3] == 1,
          "model dropped-run count");
    finish_test("dropped runs: CTRL.ENABLE, disabled cell, invalid descriptor, CORESET 12-15");
  endtask

  task automatic t_framing();
    int prbs[$];
    setup();
    // run starting at group 1 and at group 2
    send(0, 3, 0, 0, 5, 1);
    send(0, 3, 0, 0, 5, 2);
    send_prb(0, 3, 0, 0, 6, 1'b1);
    send(0, 3, 0, 0, 7, 2, 1'b1);
    // group skipped, group repeated
    send_prb(0, 3, 1, 0, 1);
    send(0, 3, 1, 0, 3, 0);
    send(0, 3, 1, 0, 3, 2);
    send_prb(0, 3, 1, 0, 4, 1'b1);
    send_prb(0, 3, 2, 0, 1);
    send(0, 3, 2, 0, 3, 0);
    send(0, 3, 2, 0, 3, 0);
    send(0, 3, 2, 0, 3, 1, 1'b1);
    // PRB not above the previous one: equal, then below
    send_prb(0, 3, 3, 0, 8);
    send_prb(0, 3, 3, 0, 8, 1'b1);
    send_prb(0, 3, 4, 0, 8);
    send_prb(0, 3, 4, 0, 7, 1'b1);
    // outside the CORESET: below first, bitmap hole, past the 45 groups, past PRB 274
    send_prb(0, 3, 5, 1, 47, 1'b1);
    prbs = '{59, 60, 61};
    send_run(0, 3, 6, 1, prbs);
    send_prb(0, 3, 7, 0, 269);
    send_prb(0, 3, 7, 0, 270, 1'b1);
    send_prb(1, 3, 0, 0, 274);
    send_prb(1, 3, 0, 0, 280, 1'b1);
    // run end and tlast on groups 0 and 1
    send_prb(0, 3, 8, 0, 2);
    send(0, 3, 8, 0, 3, 0, 1'b1);
    send_prb(0, 3, 9, 0, 2);
    send(0, 3, 9, 0, 3, 0);
    send(0, 3, 9, 0, 3, 1, 1'b1);
    send_prb(0, 3, 10, 0, 2);
    send(0, 3, 10, 0, 3, 0, 1'b0, 1'b1);
    send_prb(0, 4, 0, 0, 2);
    send(0, 4, 0, 0, 3, 0);
    send(0, 4, 0, 0, 3, 1, 1'b0, 1'b1);
    // several errors in one run count once
    send_prb(3, 4, 0, 0, 20);
    send(3, 4, 0, 0, 21, 1);
    send(3, 4, 0, 0, 22, 2);
    send(3, 4, 0, 0, 23, 0);
    send_prb(3, 4, 0, 0, 24, 1'b1);
    drain();
    finish_test("framing errors of every kind");
  endtask

  task automatic t_key_change();
    int prbs[$];
    setup();
    // whole last PRB: it ends the run
    span(prbs, 0, 3);
    send_run(0, 5, 0, 0, prbs, 1'b0, 1'b0);
    send_prb(0, 5, 0, 1, 48, 1'b1);
    // unfinished last PRB is dropped
    send_run(0, 5, 1, 0, prbs, 1'b0, 1'b0);
    send(0, 5, 1, 0, 4, 0);
    send(0, 5, 1, 0, 4, 1);
    send_prb(1, 5, 0, 0, 100, 1'b1);
    // after a framing error the key change counts nothing more
    send_prb(0, 5, 2, 0, 9);
    send(0, 5, 2, 0, 10, 1);
    send_prb(0, 5, 2, 1, 50, 1'b1);
    // key change and an error of the new run in one cycle, same cell
    send_prb(0, 5, 3, 0, 9);
    send(0, 5, 3, 1, 50, 1);
    send(0, 5, 3, 1, 50, 2, 1'b1);
    send_prb(0, 5, 4, 0, 9);
    send(0, 5, 4, 1, 50, 2);
    send_prb(0, 5, 4, 0, 12);
    send(0, 5, 4, 1, 51, 1, 1'b1);
    // key change by slot and by symbol alone
    send_prb(3, 5, 0, 0, 30);
    send_prb(3, 6, 0, 0, 31);
    send_prb(3, 6, 1, 0, 32, 1'b1, 1'b1);
    drain();
    finish_test("key changes with and without a whole last PRB");
  endtask

  task automatic t_overlap();
    int prbs[$];
    setup();
    // second run starts with copies
    span(prbs, 0, 5);
    send_run(0, 7, 0, 0, prbs);
    prbs.delete();
    span(prbs, 3, 8);
    send_run(0, 7, 0, 0, prbs, 1'b1);
    // first run ends with copies, the last released PRB ends the run
    send_run(0, 7, 1, 0, prbs);
    prbs.delete();
    span(prbs, 0, 5);
    send_run(0, 7, 1, 0, prbs);
    // copy in the middle of a run ends the unit
    prbs = '{20};
    send_run(0, 7, 1, 0, prbs);
    prbs = '{18, 19, 20, 21, 22};
    send_run(0, 7, 1, 0, prbs);
    // tlast on a copy sends a marker at the lowest free PRB
    prbs = '{23, 24, 9};
    send(0, 7, 1, 0, 0, 0);
    send(0, 7, 1, 0, 0, 1);
    send(0, 7, 1, 0, 0, 2, 1'b0, 1'b1);
    // overlap across CORESETs of one cell
    prbs.delete();
    span(prbs, 48, 53);
    send_run(0, 7, 2, 1, prbs);
    send_run(0, 7, 2, 0, prbs, 1'b1);
    drain();
    finish_test("overlap in both orders, copies inside and at the end");
  endtask

  task automatic t_markers();
    int prbs[$];
    setup();
    // free PRB after the sent ones
    span(prbs, 0, 9);
    send_run(0, 8, 0, 0, prbs);
    send(0, 8, 0, 13, 0, 0, 1'b1, 1'b1);
    // hole below the sent ones
    prbs.delete();
    span(prbs, 1, 6);
    send_run(0, 8, 1, 0, prbs);
    send_prb(0, 8, 1, 0, 7);
    send(0, 8, 1, 0, 8, 0, 1'b0, 1'b1);
    // every PRB sent: the marker has no PRB
    prbs.delete();
    span(prbs, 0, 269);
    send_run(0, 8, 2, 0, prbs);
    prbs.delete();
    span(prbs, 270, 274);
    send_run(0, 8, 2, 3, prbs);
    send(0, 8, 2, 12, 5, 1, 1'b1, 1'b1);
    // the marker of a run that starts another symbol sees the cleared bitmap
    prbs = '{0, 1, 2};
    send_run(0, 8, 3, 0, prbs);
    send(0, 8, 4, 12, 0, 0, 1'b1, 1'b1);
    // a dropped run of a disabled cell still closes its symbol
    send(2, 8, 0, 0, 0, 0, 1'b1, 1'b1);
    // back-to-back markers of different cells
    send(1, 8, 0, 14, 0, 0, 1'b1, 1'b1);
    send(3, 8, 0, 14, 0, 0, 1'b1, 1'b1);
    send(0, 8, 5, 14, 0, 0, 1'b1, 1'b1);
    drain();
    finish_test("close markers with and without a free PRB");
  endtask

  // every bundle size, duration, granularity and reference point
  task automatic t_units();
    int prbs[$] = '{
        7,
        8,
        9,
        10,
        11,
        12,
        13,
        14,
        15,
        16,
        17,
        18,
        20,
        21,
        22,
        23,
        24,
        31,
        32,
        33,
        34,
        35,
        36,
        37,
        38,
        39,
        40,
        41,
        42,
        44
    };
    int config_index = 0;
    setup();
    for (int batch = 0; batch < 8; batch++) begin
      for (int k = 4; k < 12; k++) begin
        int bundle = config_index % 4;
        int duration = (config_index / 4) % 4;
        int gran = (config_index / 16) % 2;
        int ref_point = (config_index / 32) % 2;
        set_desc(0, k, make_desc(
                 1,
                 1'(ref_point),
                 1'(gran),
                 2'(config_index),
                 2'(duration),
                 2'(bundle),
                 16'(config_index),
                 12'(config_index * 37),
                 9'd7,
                 45'h1FFF_FFFF_FFF7
                 ));
        config_index++;
      end
      commit(0);
      for (int k = 4; k < 12; k++) send_run(0, 20 + batch, k, k, prbs, 1'b1);
      wait_sent();
      check(commit_pending[0] == 0, "slot-boundary COMMIT not taken");
    end
    drain();
    finish_test("precoding units for every L, D, granularity and reference point");
  endtask

  task automatic t_credits();
    int prbs[$];
    setup();
    span(prbs, 0, 40);
    hold_credits  = 1'b1;
    credit_stalls = 0;
    send_run(0, 30, 0, 0, prbs, 1'b1);
    send_run(1, 30, 0, 0, '{100, 101, 102}, 1'b1);
    repeat (300) begin
      step();
      if (held_credit > CREDITS - 8) break;
    end
    step(50);
    check(!tready, "tready high with every credit held");
    check(credit_stalls != 0, "credits never ran out");
    hold_credits = 1'b0;
    drain();
    finish_test("credits running out and coming back");
  endtask

  task automatic t_updates();
    int prbs[$];
    setup();
    noise_min  = 40;
    noise_max  = 64;
    waits_seen = 0;
    span(prbs, 0, 3);
    for (int s = 0; s < 6; s++) begin
      send_run(0, 31, s, 0, prbs, 1'b1);
      send_run(1, 31, s, 0, '{100}, 1'b1);
    end
    drain();
    check(waits_seen > 100, $sformatf("first beats waited only %0d cycles", waits_seen));
    noise_min = 1;
    noise_max = 12;
    finish_test("first beats wait for the noise update");
  endtask

  task automatic t_commit();
    int prbs[$] = '{10, 11};
    int takes_before;
    setup();
    // at once: cell without a previous run
    set_desc(3, 0, make_desc(1, 0, 0, 2'd0, 2'd3, 2'd2, 16'hA001, 12'd50, 9'd10, {45{1'b1}}));
    commit(3);
    step(1);
    check(commit_pending[3] == 0, "COMMIT without a previous run not taken at once");
    send_run(3, 40, 0, 0, prbs, 1'b1);
    wait_sent();
    // same slot: no copy; next slot: copy before the run
    set_desc(3, 0, make_desc(1, 1, 0, 2'd0, 2'd3, 2'd2, 16'hA002, 12'd50, 9'd10, {45{1'b1}}));
    commit(3);
    send_run(3, 40, 1, 0, prbs, 1'b1);
    wait_sent();
    step(20);
    check(commit_pending[3] == 1, "COMMIT taken without a slot boundary");
    send_run(3, 41, 0, 0, prbs, 1'b1);
    wait_sent();
    check(commit_pending[3] == 0, "COMMIT not taken at the slot boundary");
    // written while a run is open: the run keeps its settings
    set_desc(3, 0, make_desc(1, 0, 0, 2'd0, 2'd3, 2'd2, 16'hA003, 12'd50, 9'd10, {45{1'b1}}));
    send_prb(3, 42, 0, 0, 10);
    wait_sent();
    commit(3);
    send_prb(3, 42, 0, 0, 11, 1'b1);
    wait_sent();
    check(commit_pending[3] == 1, "COMMIT taken inside a run");
    send_run(3, 43, 0, 0, prbs, 1'b1);
    wait_sent();
    // a copy that disables the cell forgets the previous run
    set_cell(3, 1'b0, `KPD_CEQ_ANT_1);
    commit(3);
    send_run(3, 44, 0, 0, prbs, 1'b1);
    wait_sent();
    step(5);
    set_cell(3, 1'b1, `KPD_CEQ_ANT_2);
    commit(3);
    step(1);
    check(commit_pending[3] == 0, "COMMIT after a disable not taken at once");
    // clearing CTRL.ENABLE forgets the previous run as well
    send_run(3, 45, 0, 0, prbs, 1'b1);
    wait_sent();
    ctrl_enable = 1'b0;
    step(2);
    ctrl_enable  = 1'b1;
    takes_before = takes_seen;
    commit(3);
    step(1);
    check(takes_seen == takes_before + 1, "COMMIT after CTRL.ENABLE low not taken at once");
    send_run(3, 45, 1, 0, prbs, 1'b1);
    wait_sent();
    // a COMMIT that arrives while the first beat waits for an update is not
    // taken by that beat, and waits for the next slot boundary
    noise_min = 30;
    noise_max = 40;
    send_run(3, 46, 0, 0, prbs, 1'b1);
    wait_sent();
    send_run(3, 47, 0, 0, prbs, 1'b1);
    step(12);
    check(taken_q.size() != 0, "first beat did not wait for the update");
    commit(3);
    wait_sent();
    check(commit_pending[3] == 1, "COMMIT taken by a beat that was already waiting");
    send_run(3, 48, 0, 0, prbs, 1'b1);
    wait_sent();
    check(commit_pending[3] == 0, "COMMIT not taken at the next slot boundary");
    noise_min = 1;
    noise_max = 12;
    drain();
    finish_test("COMMIT at once, at a slot boundary, inside a run, after a disable");
  endtask

  // Sends a run of cell c that closes its symbol and then the cell's next
  // run, and returns `after` cycles past the take of the next run's first
  // beat, which waits there for the noise update of the close.
  task automatic hold_next_run(int c, int slot, int symbol, int prbs[$], int after);
    int guard = 0;
    send_run(c, slot, symbol, 0, prbs, 1'b1);
    send_run(c, slot, symbol + 1, 0, prbs, 1'b1);
    while (guard < 5000 && !(taken_q.size() != 0 && taken_q[0].first &&
                             taken_q[0].beat.slot == 7'(slot) &&
                             taken_q[0].beat.symbol == 4'(symbol + 1) &&
                             cycle - taken_q[0].taken == after)) begin
      step();
      guard++;
    end
    check(guard < 5000, "first beat of the next run never taken");
    check(requests[c] != 0, "first beat of the next run does not wait");
  endtask

  task automatic check_waiting(string what);
    check(taken_q.size() != 0 && taken_q[0].first, {"first beat left before ", what});
  endtask

  // A COMMIT written now is taken at once when the cell has no previous run.
  task automatic check_previous_run(int c, bit had, string what);
    string wrong = had ? "COMMIT taken with a previous run" :
        "COMMIT not taken at once without a previous run";
    commit(c);
    step(1);
    check(commit_pending[c] == had, {what, ": ", wrong});
  endtask

  // CTRL.ENABLE written while the first beat of a run waits for its cell's
  // noise update. The run is judged by the value in the cycle after its take
  // (a write that completes in the take's cycle comes first), and a clear at
  // any time after that forgets it as the cell's previous run.
  task automatic t_enable_hold();
    int prbs[$] = '{10, 11};
    int saved_gap = gap_percent;
    setup();
    gap_percent = 0;
    noise_min   = 30;
    noise_max   = 40;

    // cleared during the wait: processed, not kept as the previous run
    hold_next_run(3, 50, 0, prbs, 2);
    ctrl_enable = 1'b0;
    step(1);
    check_waiting("the clear");
    wait_sent();
    ctrl_enable = 1'b1;
    step(1);
    check_previous_run(3, 1'b0, "cleared during the wait");
    wait_commits();

    // cleared and set again during the wait: the same
    hold_next_run(3, 51, 0, prbs, 2);
    ctrl_enable = 1'b0;
    step(2);
    ctrl_enable = 1'b1;
    step(1);
    check_waiting("the set");
    wait_sent();
    check_previous_run(3, 1'b0, "cleared and set during the wait");
    wait_commits();

    // cleared by a write that completes in the take's cycle, set during the
    // wait: dropped, and not the previous run
    hold_next_run(3, 52, 0, prbs, 1);
    ctrl_enable = 1'b0;
    step(2);
    ctrl_enable = 1'b1;
    step(1);
    check_waiting("the set");
    wait_sent();
    check_previous_run(3, 1'b0, "taken after a clear, set during the wait");
    wait_commits();

    // set by a write that completes in the take's cycle: processed and kept
    // as the previous run, so the COMMIT waits for the next slot
    ctrl_enable = 1'b0;
    hold_next_run(3, 53, 0, prbs, 1);
    ctrl_enable = 1'b1;
    wait_sent();
    check_previous_run(3, 1'b1, "taken after a set");
    send_run(3, 53, 2, 0, prbs, 1'b1);
    wait_sent();
    check(commit_pending[3] == 1, "COMMIT taken without a slot boundary");
    send_run(3, 54, 0, 0, prbs, 1'b1);
    wait_sent();
    check(commit_pending[3] == 0, "COMMIT not taken at the slot boundary");

    // taken while clear, set during the wait: dropped, not the previous run
    ctrl_enable = 1'b0;
    hold_next_run(3, 55, 0, prbs, 2);
    ctrl_enable = 1'b1;
    step(1);
    check_waiting("the set");
    wait_sent();
    check_previous_run(3, 1'b0, "taken while clear, set during the wait");

    drain();
    // dropped: the runs of slot 52 symbol 1, slot 53 symbol 0 and both of slot 55
    check(got_dropped[3] == 4, $sformatf("cell 3 DROPPED %0d want 4", got_dropped[3]));
    gap_percent = saved_gap;
    noise_min   = 1;
    noise_max   = 12;
    finish_test("CTRL.ENABLE written while a first beat waits");
  endtask

  // CTRL.ENABLE flipping under random traffic, without COMMITs
  task automatic t_enable_random();
    int moves_before = enable_moves;
    int moves;
    setup();
    random_config();
    for (int c = 0; c < CELLS; c++) commit(c);
    wait_commits();
    noise_min    = 4;
    noise_max    = 30;
    enable_churn = 4;
    random_traffic(60, 10, 110, 200, 1'b0);
    wait_sent();
    enable_churn = 0;
    ctrl_enable  = 1'b1;
    drain();
    noise_min = 1;
    noise_max = 12;
    moves = enable_moves - moves_before;
    check(moves > 50, $sformatf(
          "CTRL.ENABLE moved in only %0d cycles of a waiting first beat", moves));
    finish_test("CTRL.ENABLE flipping under random traffic");
  endtask

  // A run keeps the scale of the cell as its first beat leaves the input
  // register. The first part is the short run at the end of a symbol whose
  // COMMIT copy is triggered by the next slot's first beat, the second moves
  // every cell's scale in every cycle.
  task automatic t_scale();
    int prbs[$];
    int moved_before;
    setup();
    scale_churn = 0;
    noise_min   = 20;
    noise_max   = 40;
    span(prbs, 0, 5);
    send_run(0, 5, 0, 0, prbs, 1'b1);
    send_run(0, 5, 1, 0, prbs, 1'b0);
    wait_sent();
    set_cell(0, 1'b1, `KPD_CEQ_ANT_4);
    commit(0);
    send_run(0, 5, 1, 0, '{30, 31}, 1'b1);
    send_run(0, 6, 0, 0, prbs, 1'b1);
    wait_sent();
    check(commit_pending[0] == 0, "COMMIT not taken at the slot boundary");
    drain();
    noise_min    = 1;
    noise_max    = 12;
    scale_churn  = 100;
    moved_before = scale_moved;
    random_traffic(30, 10, 70);
    drain();
    check(scale_moved - moved_before > 100, $sformatf(
          "only %0d tokens left while their cell's scale differed from the run's",
          scale_moved - moved_before
          ));
    scale_churn = 5;
    finish_test("scale taken as the run's first beat leaves the input register");
  endtask

  // random multi-cell traffic with errors, copies and control changes
  function automatic void member_prbs(int c, int k, ref int prbs[$]);
    bit [DESC_W-1:0] desc = desc_shadow[(12*c+k)*DESC_W+:DESC_W];
    int              first = int'(desc[`KPD_CEQ_D_FIRST_PRB]);
    for (int p = first; p < NPRB && p < first + 270; p++) begin
      if (desc[`KPD_CEQ_D_BITMAP] >> ((p - first) / 6) & 1) prbs.push_back(p);
    end
  endfunction

  task automatic random_config();
    for (int c = 0; c < CELLS; c++) begin
      set_cell(c, c != 2 || $urandom_range(1), 2'($urandom));
      for (int k = 0; k < 12; k++) begin
        bit [44:0] map = {$urandom, $urandom};
        if ($urandom_range(3) == 0) map = '1;
        set_desc(c, k, make_desc(
                 $urandom_range(
                     7
                 ) != 0,
                 1'($urandom),
                 1'($urandom),
                 2'($urandom),
                 2'($urandom),
                 2'($urandom),
                 16'($urandom),
                 12'($urandom),
                 9'($urandom_range(
                     200
                 )),
                 map
                 ));
      end
    end
  endtask

  task automatic random_run(int c, int slot, int symbol, bit last, int error_percent);
    int    coreset = $urandom_range(11);
    int    members[$];
    int    prbs[$];
    beat_t beats[$];
    int    count;
    if ($urandom_range(19) == 0) coreset = 12 + $urandom_range(3);
    if (coreset < 12) member_prbs(c, coreset, members);
    if (members.size() == 0) members.push_back($urandom_range(274));
    count = $urandom_range(8, 1);
    begin
      int start = $urandom_range(members.size() - 1);
      for (int i = start; i < members.size() && prbs.size() < count; i++) begin
        if ($urandom_range(4) != 0) prbs.push_back(members[i]);
      end
      if (prbs.size() == 0) prbs.push_back(members[start]);
    end
    foreach (prbs[i]) begin
      for (int g = 0; g < 3; g++) begin
        beat_t b;
        b.cell_no = 2'(c);
        b.slot    = 7'(slot);
        b.symbol  = 4'(symbol);
        b.coreset = 4'(coreset);
        b.prb     = 9'(prbs[i]);
        b.group   = 2'(g);
        b.run_end = (i == prbs.size() - 1) && g == 2;
        b.tlast   = b.run_end && last;
        b.data    = random_data();
        beats.push_back(b);
      end
    end
    if ($urandom_range(99) < error_percent) begin
      int where = $urandom_range(beats.size() - 1);
      case ($urandom_range(
          5
      ))
        0: if (!beats[where].tlast) beats.delete(where);
        1: beats.insert(where, beats[where]);
        2: beats[where].prb = 9'($urandom_range(280));
        3: if (!last) beats[beats.size()-1].run_end = 1'b0;
        4: beats[where].run_end = 1'b1;
        default: beats[where].group = 2'($urandom);
      endcase
    end
    foreach (beats[i]) stim_q.push_back(beats[i]);
  endtask

  task automatic random_traffic(int symbols, int error_percent, int first_slot,
                                input int backlog = 200, input bit commits = 1'b1);
    for (int s = 0; s < symbols; s++) begin
      int slot = first_slot + s / 3;
      int symbol = s % 3;
      int runs_left[CELLS];
      int left = 0;
      for (int c = 0; c < CELLS; c++) begin
        runs_left[c] = $urandom_range(3, 1);
        left += runs_left[c];
      end
      while (left != 0) begin
        int c = $urandom_range(CELLS - 1);
        if (runs_left[c] == 0) continue;
        runs_left[c]--;
        left--;
        random_run(c, slot, symbol, runs_left[c] == 0, error_percent);
        // copies: a run of the same cell and symbol again
        if ($urandom_range(9) == 0 && runs_left[c] != 0) random_run(c, slot, symbol, 1'b0, 0);
      end
      if (commits && $urandom_range(7) == 0) begin
        int c = $urandom_range(CELLS - 1);
        set_desc(c, $urandom_range(11), make_desc(
                 1,
                 1'($urandom),
                 1'($urandom),
                 2'($urandom),
                 2'($urandom),
                 2'($urandom),
                 16'($urandom),
                 12'($urandom),
                 9'($urandom_range(
                     100
                 )),
                 {
                   $urandom, $urandom
                 }
                 ));
        commit(c);
      end
      if ($urandom_range(15) == 0) hold_credits = !hold_credits;
      gap_percent = $urandom_range(40);
      for (int wait_cycles = 0; stim_q.size() > backlog; wait_cycles++) begin
        step();
        if (wait_cycles > 300) hold_credits = 1'b0;
      end
    end
    hold_credits = 1'b0;
  endtask

  task automatic t_random(int symbols);
    setup();
    random_config();
    for (int c = 0; c < CELLS; c++) commit(c);
    wait_commits();
    random_traffic(symbols, 25, 60);
    drain();
    finish_test($sformatf("random traffic, %0d symbols", symbols));
  endtask

  task automatic t_reset();
    setup();
    random_config();
    for (int c = 0; c < CELLS; c++) commit(c);
    wait_commits();
    random_traffic(12, 10, 80, 100000);
    step(400);
    check(stim_q.size() != 0, "traffic ended before the reset");
    rst_n = 1'b0;
    step(1);
    check(!tready, "tready high in reset");
    step(3);
    stim_q.delete();
    hold_credits = 1'b0;
    cell_act = '0;
    desc_act = '0;
    commit_pending = '0;
    ctrl_enable = 1'b0;
    rst_n = 1'b1;
    step(2);
    check(dut.u_entry.credit_reg == CREDITS, "credit counter after reset");
    ctrl_enable = 1'b1;
    for (int c = 0; c < CELLS; c++) commit(c);
    wait_commits();
    random_traffic(20, 10, 90);
    drain();
    finish_test("reset in mid-traffic");
  endtask

  initial begin
    int seed;
    if ($test$plusargs("debug")) begin
      forever begin
        #1000000;
        $display(
            "[%0d] stim %0d presenting %0d taken %0d tready %0d credit %0d held %0d hold %0d req %0d %0d %0d %0d exp %0d dut %0d",
            cycle, stim_q.size(), presenting, taken_q.size(), tready, model_credit, held_credit,
            hold_credits, requests[0], requests[1], requests[2], requests[3], exp_q.size(),
            dut_q.size());
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("kpd_ceq_in unit tests, seed %0d", seed);
    step(2);
    t_basic();
    t_dropped();
    t_framing();
    t_key_change();
    t_overlap();
    t_markers();
    t_units();
    t_credits();
    t_updates();
    t_commit();
    t_scale();
    t_reset();
    t_random(300);
    t_enable_hold();
    t_enable_random();

    $display("%0d tokens and %0d markers checked, %0d first-beat wait cycles, %0d COMMIT takes",
             tokens_checked, markers_checked, waits_seen, takes_seen);
    $display("%0d units ended at a bundle boundary inside a contiguous span", bundle_ends);
    $display("%0d tokens left while their cell's scale differed from the run's", scale_moved);
    $display("%0d cycles of a waiting first beat with CTRL.ENABLE changed since its take",
             enable_moves);
    $display("highest data ring level %0d of 16, release queue level %0d of 8", ring_max,
             queue_max);
    $display("longest close-to-last-token latency %0d cycles (limit %0d)", max_latency,
             LATENCY_MAX);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ceq_in unit tests failed");
    $finish;
  end

endmodule
