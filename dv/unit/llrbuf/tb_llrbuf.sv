// Unit testbench of kpd_llrbuf with a behavioural reference model
`timescale 1ns / 1ps
`include "kpd_defs.vh"

module tb_llrbuf;

  localparam NPRB = 275;
  localparam SYM_ROWS = 275;

  typedef struct packed {
    logic [1:0]  cell_no;
    logic [6:0]  slot;
    logic [3:0]  sym;
    logic [8:0]  prb;
    logic [3:0]  re;
    logic [3:0]  nre;
    logic        last;
    logic [95:0] data;
  } beat_t;

  typedef struct packed {
    logic [2:0] ctx;
    logic [6:0] slot;
    logic [3:0] first;
    logic [3:0] last;
  } win_t;

  // DUT
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       tvalid = 1'b0;
  wire                        tready;
  logic [`KPD_LLR_TDATA_W-1:0] tdata = '0;
  logic [`KPD_LLR_TUSER_W-1:0] tuser = '0;
  logic                       tlast = 1'b0;
  logic                       win_valid = 1'b0;
  wire                        win_ready;
  logic [1:0]                 win_cell = '0;
  logic [2:0]                 win_ctx = '0;
  logic [6:0]                 win_slot = '0;
  logic [3:0]                 win_first = '0;
  logic [3:0]                 win_last = '0;
  logic                       cancel_valid = 1'b0;
  logic [1:0]                 cancel_cell = '0;
  logic [2:0]                 cancel_ctx = '0;
  logic [3:0]                 hold_cells = '0;
  wire                        prog_valid;
  wire  [1:0]                 prog_cell;
  wire  [2:0]                 prog_ctx;
  wire                        prog_bound;
  wire  [1:0]                 prog_buf;
  wire  [3:0]                 prog_sym;
  wire                        prog_closed;
  logic                       rd_valid = 1'b0;
  wire                        rd_ready;
  logic [1:0]                 rd_buf = '0;
  logic [9:0]                 rd_row = '0;
  wire                        rd_resp_valid;
  wire  [107:0]               rd_resp_data;
  wire                        rd_resp_written;
  logic                       rel_valid = 1'b0;
  logic [1:0]                 rel_buf = '0;
  wire  [15:0]                err_event;

  always #1 clk = ~clk;

  kpd_llrbuf u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(tvalid),
      .s_axis_llr_tready(tready),
      .s_axis_llr_tdata (tdata),
      .s_axis_llr_tuser (tuser),
      .s_axis_llr_tlast (tlast),
      .s_win_valid      (win_valid),
      .s_win_ready      (win_ready),
      .s_win_cell       (win_cell),
      .s_win_ctx        (win_ctx),
      .s_win_slot       (win_slot),
      .s_win_first_sym  (win_first),
      .s_win_last_sym   (win_last),
      .cancel_valid     (cancel_valid),
      .cancel_cell      (cancel_cell),
      .cancel_ctx       (cancel_ctx),
      .hold_cells       (hold_cells),
      .prog_valid       (prog_valid),
      .prog_cell        (prog_cell),
      .prog_ctx         (prog_ctx),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_buf           (rd_buf),
      .rd_row           (rd_row),
      .rd_resp_valid    (rd_resp_valid),
      .rd_resp_data     (rd_resp_data),
      .rd_resp_written  (rd_resp_written),
      .rel_valid        (rel_valid),
      .rel_buf          (rel_buf),
      .err_event        (err_event)
  );

  // test bookkeeping
  int    fails_in_test;
  int    passed = 0;
  int    failed = 0;
  string first_fail;

  function automatic void fail(input string why);
    if (fails_in_test == 0) first_fail = why;
    fails_in_test++;
  endfunction

  // monitors
  int    got_short, got_unplanned, got_framing;
  bit    ev_seen      [32];
  bit    ev_bound     [32];
  bit [1:0] ev_buf    [32];
  bit [3:0] ev_sym    [32];
  bit    ev_closed    [32];
  int    ev_count     [32];
  bit    no_more_ev   [32];
  int    stall_run, stall_max;
  int    win_wait_max;
  bit    watchdog_on;
  int    watchdog_limit;

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_event[`KPD_E_INPUT_SHORT]) got_short++;
      if (err_event[`KPD_E_INPUT_UNPLAN]) got_unplanned++;
      if (err_event[`KPD_E_INPUT_FRAMING]) got_framing++;
      if (prog_valid) begin
        int key;
        key = prog_cell * 8 + prog_ctx;
        if (no_more_ev[key]) fail($sformatf("progress for cancelled or closed window %0d", key));
        if (ev_seen[key] && ev_bound[key] && prog_bound && ev_buf[key] != prog_buf)
          fail($sformatf("window %0d changed buffer", key));
        ev_seen[key]   = 1'b1;
        ev_bound[key]  = prog_bound;
        ev_buf[key]    = prog_buf;
        ev_sym[key]    = prog_sym;
        ev_closed[key] = prog_closed;
        ev_count[key]++;
        if (prog_closed) no_more_ev[key] = 1'b1;
      end
      if (tvalid && !tready) begin
        stall_run++;
        if (stall_run > stall_max) stall_max = stall_run;
        if (watchdog_on && stall_run > watchdog_limit)
          fail($sformatf("tready low for more than %0d cycles", watchdog_limit));
      end else begin
        stall_run = 0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // reference model
  // ---------------------------------------------------------------------
  win_t       m_win       [4][$];
  bit         m_bound     [32];
  int         m_sym       [32];
  bit         m_closed    [32];
  bit         m_used      [32];
  bit         m_cancelled [32];
  bit [107:0] m_rows      [int];
  // cancelled symbols of the two slots with the latest cancels, newest last
  int         m_rec_slot  [4][$];
  bit [13:0]  m_rec_mask  [4][$];
  int         m_retired   [4][$];
  int         m_short, m_unplanned, m_framing;
  // partial REG per cell
  bit         p_valid     [4];
  int         p_slot      [4];
  int         p_sym       [4];
  int         p_prb       [4];
  int         p_cnt       [4];
  int         p_ctx       [4];
  bit [11:0]  p_re        [4][9];

  function automatic void model_reset();
    for (int c = 0; c < 4; c++) begin
      m_win[c].delete();
      m_retired[c].delete();
      m_rec_slot[c].delete();
      m_rec_mask[c].delete();
      p_valid[c] = 0;
    end
    for (int k = 0; k < 32; k++) begin
      m_bound[k] = 0;
      m_sym[k] = -1;
      m_closed[k] = 0;
      m_used[k] = 0;
      m_cancelled[k] = 0;
    end
    m_rows.delete();
    m_short = 0;
    m_unplanned = 0;
    m_framing = 0;
  endfunction

  function automatic void model_publish(int cell_no, win_t w);
    int key;
    key = cell_no * 8 + w.ctx;
    m_win[cell_no].push_back(w);
    m_used[key] = 1;
    m_bound[key] = 0;
    m_sym[key] = -1;
    m_closed[key] = 0;
    m_cancelled[key] = 0;
    for (int r = 0; r < 1024; r++) if (m_rows.exists(key * 1024 + r)) m_rows.delete(key * 1024 + r);
  endfunction

  function automatic void model_retire(int cell_no);
    int s;
    s = m_win[cell_no][0].slot;
    if (m_retired[cell_no].size() == 0 || m_retired[cell_no][$] != s) m_retired[cell_no].push_back(s);
    m_closed[cell_no * 8 + m_win[cell_no][0].ctx] = 1;
    void'(m_win[cell_no].pop_front());
  endfunction

  function automatic void model_record(int cell_no, win_t w);
    bit [13:0] mask;
    mask = '0;
    for (int s = w.first; s <= w.last; s++) mask[s] = 1;
    foreach (m_rec_slot[cell_no][i]) begin
      if (m_rec_slot[cell_no][i] == w.slot) begin
        mask |= m_rec_mask[cell_no][i];
        m_rec_slot[cell_no].delete(i);
        m_rec_mask[cell_no].delete(i);
        break;
      end
    end
    m_rec_slot[cell_no].push_back(w.slot);
    m_rec_mask[cell_no].push_back(mask);
    if (m_rec_slot[cell_no].size() > 2) begin
      void'(m_rec_slot[cell_no].pop_front());
      void'(m_rec_mask[cell_no].pop_front());
    end
  endfunction

  function automatic bit model_recorded(int cell_no, int slot, int sym);
    foreach (m_rec_slot[cell_no][i])
      if (m_rec_slot[cell_no][i] == slot && m_rec_mask[cell_no][i][sym]) return 1;
    return 0;
  endfunction

  function automatic void model_cancel(int cell_no, int ctx);
    int key;
    key = cell_no * 8 + ctx;
    m_cancelled[key] = 1;
    for (int i = 0; i < m_win[cell_no].size(); i++) begin
      if (m_win[cell_no][i].ctx == ctx) begin
        model_record(cell_no, m_win[cell_no][i]);
        m_win[cell_no].delete(i);
        break;
      end
    end
    if (p_valid[cell_no] && p_ctx[cell_no] == ctx) p_valid[cell_no] = 0;
  endfunction

  function automatic bit covers(win_t w, int slot, int sym);
    return (w.slot == slot) && (sym >= w.first) && (sym <= w.last);
  endfunction

  function automatic bit model_older(int cell_no, int slot);
    int current;
    if (m_win[cell_no].size() != 0) current = m_win[cell_no][0].slot;
    else if (m_retired[cell_no].size() != 0) current = m_retired[cell_no][$];
    else return 0;
    if (slot == current) return 0;
    foreach (m_retired[cell_no][i]) if (m_retired[cell_no][i] == slot) return 1;
    return 0;
  endfunction

  function automatic bit [11:0] clamp_re(bit [11:0] value);
    bit [11:0] out;
    out = value;
    if (out[5:0] == 6'b100000) out[5:0] = 6'b100001;
    if (out[11:6] == 6'b100000) out[11:6] = 6'b100001;
    return out;
  endfunction

  // REG assembly, one RE at a time
  function automatic void model_regs(beat_t b, int key, int first);
    bit broken;
    broken = 0;
    for (int k = 0; k < b.nre; k++) begin
      int pos, prb, ri;
      pos = b.re + k;
      prb = b.prb + pos / 9;
      ri  = pos % 9;
      if (prb >= NPRB) begin
        broken = 1;
        p_valid[b.cell_no] = 0;
        continue;
      end
      if (ri == 0) begin
        if (p_valid[b.cell_no]) broken = 1;
        p_valid[b.cell_no] = 1;
        p_slot[b.cell_no] = b.slot;
        p_sym[b.cell_no] = b.sym;
        p_prb[b.cell_no] = prb;
        p_cnt[b.cell_no] = 0;
        p_ctx[b.cell_no] = key % 8;
      end else if (!(p_valid[b.cell_no] && p_slot[b.cell_no] == b.slot && p_sym[b.cell_no] == b.sym &&
                     p_prb[b.cell_no] == prb && p_cnt[b.cell_no] == ri)) begin
        broken = 1;
        p_valid[b.cell_no] = 0;
        continue;
      end
      p_re[b.cell_no][ri] = b.data[k*12+:12];
      p_cnt[b.cell_no]++;
      if (p_cnt[b.cell_no] == 9) begin
        bit [107:0] row;
        for (int j = 0; j < 9; j++) row[j*12+:12] = clamp_re(p_re[b.cell_no][j]);
        m_rows[key * 1024 + (b.sym - first) * SYM_ROWS + prb] = row;
        p_valid[b.cell_no] = 0;
      end
    end
    if (b.last && p_valid[b.cell_no]) begin
      broken = 1;
      p_valid[b.cell_no] = 0;
    end
    if (broken) m_framing++;
  endfunction

  // returns 0 when the beat is held
  function automatic bit model_beat(beat_t b);
    int c;
    c = b.cell_no;
    forever begin
      bit later;
      if (m_win[c].size() != 0 && covers(m_win[c][0], b.slot, b.sym)) begin
        win_t h;
        int key;
        h = m_win[c][0];
        key = c * 8 + h.ctx;
        m_bound[key] = 1;
        model_regs(b, key, h.first);
        if (b.last) begin
          if (m_sym[key] < int'(b.sym)) m_sym[key] = int'(b.sym);
          if (b.sym == h.last) model_retire(c);
        end
        return 1;
      end
      later = 0;
      if (m_win[c].size() != 0) begin
        if (m_win[c][0].slot == b.slot && b.sym > m_win[c][0].last) later = 1;
        for (int i = 1; i < m_win[c].size(); i++) if (covers(m_win[c][i], b.slot, b.sym)) later = 1;
      end
      if (later) begin
        m_short++;
        model_retire(c);
        continue;
      end
      if (hold_cells[c]) return 0;
      if (model_recorded(c, b.slot, b.sym) || model_older(c, b.slot)) return 1;
      m_unplanned++;
      return 1;
    end
  endfunction

  // ---------------------------------------------------------------------
  // stimulus helpers
  // ---------------------------------------------------------------------
  beat_t model_queue[$];

  function automatic bit [11:0] rand_re();
    bit [11:0] value;
    value = 12'($urandom);
    if ($urandom_range(0, 15) == 0) value[5:0] = 6'b100000;
    return value;
  endfunction

  // beats of one symbol: runs of adjacent PRBs cut into beats of 1..8 REs
  function automatic void make_symbol(ref beat_t q[$], input int cell_no, input int slot,
                                      input int sym, input int nprb, input int max_nre);
    int prbs[$];
    bit used[NPRB];
    int start;
    while (prbs.size() < nprb) begin
      int run, base;
      base = $urandom_range(0, NPRB - 1);
      run = $urandom_range(1, 6);
      for (int i = 0; i < run && prbs.size() < nprb; i++) begin
        if (base + i >= NPRB || used[base+i]) break;
        used[base+i] = 1;
        prbs.push_back(base + i);
      end
    end
    start = 0;
    while (start < prbs.size()) begin
      int stop, total, pos;
      stop = start;
      while (stop + 1 < prbs.size() && prbs[stop+1] == prbs[stop] + 1) stop++;
      total = (stop - start + 1) * 9;
      pos = 0;
      while (pos < total) begin
        beat_t b;
        int n;
        n = $urandom_range(1, max_nre);
        if (n > total - pos) n = total - pos;
        b = '0;
        b.data = {$urandom, $urandom, $urandom};
        b.cell_no = cell_no;
        b.slot = slot;
        b.sym = sym;
        b.prb = prbs[start+pos/9];
        b.re = pos % 9;
        b.nre = n;
        for (int k = 0; k < n; k++) b.data[k*12+:12] = rand_re();
        q.push_back(b);
        pos += n;
      end
      start = stop + 1;
    end
    q[$].last = 1;
  endfunction

  // random interleave that keeps the order inside each cell_no
  function automatic void interleave(ref beat_t out[$], input beat_t a[$], input beat_t b[$],
                                     input beat_t c[$], input beat_t d[$]);
    int ia, ib, ic, id;
    ia = 0;
    ib = 0;
    ic = 0;
    id = 0;
    while (ia < a.size() || ib < b.size() || ic < c.size() || id < d.size()) begin
      int pick;
      pick = $urandom_range(0, 3);
      if (pick == 0 && ia < a.size()) out.push_back(a[ia++]);
      else if (pick == 1 && ib < b.size()) out.push_back(b[ib++]);
      else if (pick == 2 && ic < c.size()) out.push_back(c[ic++]);
      else if (pick == 3 && id < d.size()) out.push_back(d[id++]);
    end
  endfunction

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    tvalid = 1'b0;
    win_valid = 1'b0;
    cancel_valid = 1'b0;
    rd_valid = 1'b0;
    rel_valid = 1'b0;
    hold_cells = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    model_queue.delete();
    got_short = 0;
    got_unplanned = 0;
    got_framing = 0;
    for (int k = 0; k < 32; k++) begin
      ev_seen[k] = 0;
      ev_count[k] = 0;
      no_more_ev[k] = 0;
      ev_closed[k] = 0;
      ev_bound[k] = 0;
    end
    stall_run = 0;
    stall_max = 0;
    win_wait_max = 0;
    watchdog_on = 1;
    watchdog_limit = 2;
    fails_in_test = 0;
  endtask

  task automatic publish(input int cell_no, input int ctx, input int slot, input int first,
                         input int last);
    win_t w;
    int   wait_cycles;
    w.ctx = ctx;
    w.slot = slot;
    w.first = first;
    w.last = last;
    @(negedge clk);
    win_valid = 1'b1;
    win_cell = cell_no;
    win_ctx = ctx;
    win_slot = slot;
    win_first = first;
    win_last = last;
    @(posedge clk);
    wait_cycles = 0;
    while (!win_ready) begin
      wait_cycles++;
      // a refused window is withdrawn under reset, so the handshake rule still holds
      if (wait_cycles > 200) begin
        fail($sformatf("window of cell %0d ctx %0d not accepted in 200 cycles", cell_no, ctx));
        @(negedge clk);
        rst_n = 1'b0;
        win_valid = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        break;
      end
      @(posedge clk);
    end
    if (wait_cycles > win_wait_max) win_wait_max = wait_cycles;
    @(negedge clk);
    win_valid = 1'b0;
    model_publish(cell_no, w);
    no_more_ev[cell_no*8+ctx] = 0;
    ev_seen[cell_no*8+ctx] = 0;
  endtask

  task automatic cancel(input int cell_no, input int ctx);
    @(negedge clk);
    cancel_valid = 1'b1;
    cancel_cell = cell_no;
    cancel_ctx = ctx;
    @(negedge clk);
    cancel_valid = 1'b0;
    no_more_ev[cell_no*8+ctx] = 1;
    model_cancel(cell_no, ctx);
  endtask

  task automatic release_buf(input int buffer);
    @(negedge clk);
    rel_valid = 1'b1;
    rel_buf = buffer;
    @(negedge clk);
    rel_valid = 1'b0;
  endtask

  // drive beats; the model sees each beat once it is no longer held
  task automatic send(input beat_t q[$], input int gap_pct);
    foreach (q[i]) begin
      @(negedge clk);
      while ($urandom_range(0, 99) < gap_pct) begin
        tvalid = 1'b0;
        @(negedge clk);
      end
      tvalid = 1'b1;
      tdata = q[i].data;
      tuser = {q[i].nre, q[i].re, q[i].prb, q[i].sym, q[i].slot, q[i].cell_no};
      tlast = q[i].last;
      @(posedge clk);
      while (!tready) @(posedge clk);
      model_queue.push_back(q[i]);
    end
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  // let the model consume what the DUT has taken, up to a held beat
  function automatic void model_run();
    while (model_queue.size() != 0) begin
      if (!model_beat(model_queue[0])) break;
      void'(model_queue.pop_front());
    end
  endfunction

  task automatic drain();
    repeat (12) @(negedge clk);
    model_run();
  endtask

  // read one row through the read port
  task automatic read_row(input int buffer, input int row, output bit [107:0] data,
                          output bit written);
    @(negedge clk);
    rd_valid = 1'b1;
    rd_buf = buffer;
    rd_row = row;
    @(posedge clk);
    while (!rd_ready) @(posedge clk);
    @(negedge clk);
    rd_valid = 1'b0;
    @(posedge clk);
    if (rd_resp_valid) fail("read response after one cycle");
    @(posedge clk);
    if (!rd_resp_valid) fail("no read response after two cycles");
    data = rd_resp_data;
    written = rd_resp_written;
  endtask

  // compare every row of every window the model knows with the buffers
  task automatic check_windows(input int nsyms_max);
    if (got_short != m_short) fail($sformatf("INPUT_SHORT %0d, expected %0d", got_short, m_short));
    if (got_unplanned != m_unplanned)
      fail($sformatf("INPUT_UNPLANNED %0d, expected %0d", got_unplanned, m_unplanned));
    if (got_framing != m_framing)
      fail($sformatf("INPUT_FRAMING %0d, expected %0d", got_framing, m_framing));
    for (int key = 0; key < 32; key++) begin
      if (!m_used[key] || m_cancelled[key]) continue;
      if (m_bound[key] != (ev_seen[key] && ev_bound[key]))
        fail($sformatf("window %0d bound %0d, expected %0d", key, ev_bound[key], m_bound[key]));
      if (m_closed[key] != (ev_seen[key] && ev_closed[key]))
        fail($sformatf("window %0d closed %0d, expected %0d", key, ev_closed[key], m_closed[key]));
      if (m_sym[key] >= 0 && (!ev_seen[key] || ev_sym[key] != m_sym[key]))
        fail($sformatf("window %0d symbol %0d, expected %0d", key, ev_sym[key], m_sym[key]));
      if (m_sym[key] < 0 && ev_seen[key] && ev_sym[key] != 4'hf)
        fail($sformatf("window %0d symbol %0d, expected none", key, ev_sym[key]));
      if (m_bound[key] && ev_seen[key]) begin
        for (int row = 0; row < nsyms_max * SYM_ROWS; row++) begin
          bit [107:0] data;
          bit written;
          read_row(ev_buf[key], row, data, written);
          if (written != m_rows.exists(key * 1024 + row)) begin
            fail($sformatf("window %0d row %0d written %0d", key, row, written));
          end else if (written && data != m_rows[key*1024+row]) begin
            fail($sformatf("window %0d row %0d data differs", key, row));
          end
        end
      end
    end
  endtask

  task automatic finish_test(input string name);
    if (fails_in_test == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_fail, fails_in_test);
      failed++;
    end
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  task automatic test_reg_assembly();
    beat_t q[$];
    do_reset();
    publish(0, 2, 3, 1, 3);
    for (int s = 1; s <= 3; s++) make_symbol(q, 0, 3, s, 60, 8);
    send(q, 0);
    drain();
    if (m_framing != 0) fail("stimulus produced framing errors");
    check_windows(3);
    finish_test("reg_assembly");
  endtask

  task automatic test_short_beats();
    beat_t q[$];
    do_reset();
    publish(1, 0, 9, 0, 0);
    make_symbol(q, 1, 9, 0, 30, 2);
    send(q, 30);
    drain();
    check_windows(1);
    finish_test("short_beats");
  endtask

  task automatic test_interleaved_cells();
    beat_t a[$], b[$], c[$], d[$], q[$];
    do_reset();
    publish(0, 0, 4, 0, 1);
    publish(1, 3, 4, 0, 2);
    publish(2, 5, 7, 2, 2);
    publish(3, 7, 4, 1, 2);
    for (int s = 0; s <= 1; s++) make_symbol(a, 0, 4, s, 25, 8);
    for (int s = 0; s <= 2; s++) make_symbol(b, 1, 4, s, 25, 8);
    make_symbol(c, 2, 7, 2, 40, 8);
    for (int s = 1; s <= 2; s++) make_symbol(d, 3, 4, s, 25, 8);
    interleave(q, a, b, c, d);
    send(q, 10);
    drain();
    check_windows(3);
    finish_test("interleaved_cells");
  endtask

  task automatic test_framing();
    beat_t q[$], broken[$];
    do_reset();
    publish(2, 1, 11, 0, 1);
    for (int s = 0; s <= 1; s++) make_symbol(q, 2, 11, s, 40, 8);
    // lose beats and shift starts
    foreach (q[i]) begin
      int pick;
      pick = $urandom_range(0, 19);
      if (pick == 0 && !q[i].last) continue;
      if (pick == 1 && q[i].re == 0 && q[i].nre < 8) q[i].re = 1;
      // a symbol end inside a REG
      if (pick == 2 && q[i].sym == 0 && q[i].re + q[i].nre < 9) q[i].last = 1;
      broken.push_back(q[i]);
    end
    send(broken, 0);
    drain();
    if (m_framing == 0) fail("stimulus produced no framing errors");
    check_windows(2);
    finish_test("framing");
  endtask

  task automatic test_early_close();
    beat_t q[$];
    do_reset();
    publish(0, 0, 5, 0, 2);
    publish(0, 1, 5, 4, 5);
    publish(0, 2, 6, 0, 1);
    make_symbol(q, 0, 5, 0, 20, 8);
    make_symbol(q, 0, 5, 1, 20, 8);
    q[$].last = 0;
    make_symbol(q, 0, 5, 4, 20, 8);
    make_symbol(q, 0, 6, 0, 20, 8);
    make_symbol(q, 0, 6, 1, 20, 8);
    send(q, 0);
    drain();
    if (m_short != 2) fail($sformatf("model expects %0d early closes", m_short));
    check_windows(3);
    finish_test("early_close");
  endtask

  task automatic test_unplanned();
    beat_t q[$], late[$];
    do_reset();
    make_symbol(q, 2, 20, 0, 5, 8);
    send(q, 0);
    publish(2, 4, 21, 3, 3);
    q.delete();
    make_symbol(q, 2, 21, 3, 10, 8);
    make_symbol(q, 2, 21, 2, 3, 8);
    send(q, 0);
    drain();
    // older slot after the next window opened
    publish(2, 5, 22, 0, 0);
    q.delete();
    make_symbol(q, 2, 22, 0, 1, 8);
    make_symbol(late, 2, 21, 3, 3, 8);
    q = {q[0:0], late, q[1:$]};
    send(q, 0);
    drain();
    if (m_unplanned == 0) fail("model expects no unplanned beats");
    check_windows(1);
    finish_test("unplanned");
  endtask

  task automatic test_hold();
    beat_t q[$];
    do_reset();
    watchdog_on = 0;
    hold_cells = 4'b0010;
    make_symbol(q, 1, 30, 0, 15, 8);
    fork
      send(q, 0);
      begin
        repeat (40) @(negedge clk);
        if (stall_max < 20) fail("beats were not held");
        publish(1, 6, 30, 0, 0);
        repeat (5) @(negedge clk);
        hold_cells = 4'b0000;
      end
    join
    drain();
    if (got_unplanned != 0) fail("held beats were dropped");
    check_windows(1);
    finish_test("hold");
  endtask

  // slot 0 comes back in a new frame while its tick is still planned
  task automatic test_hold_slot_reuse();
    beat_t q[$];
    do_reset();
    publish(1, 0, 0, 0, 0);
    make_symbol(q, 1, 0, 0, 6, 8);
    send(q, 0);
    drain();
    publish(1, 1, 10, 0, 0);
    q.delete();
    make_symbol(q, 1, 10, 0, 6, 8);
    send(q, 0);
    drain();
    watchdog_on = 0;
    hold_cells = 4'b0010;
    q.delete();
    make_symbol(q, 1, 0, 0, 12, 8);
    fork
      send(q, 0);
      begin
        repeat (40) @(negedge clk);
        if (stall_max < 20) fail("beats of the reused slot were not held");
        publish(1, 2, 0, 0, 0);
        repeat (5) @(negedge clk);
        hold_cells = 4'b0000;
      end
    join
    drain();
    if (got_unplanned != 0) fail("held beats were dropped");
    if (!(ev_seen[1*8+2] && ev_closed[1*8+2])) fail("window of the reused slot did not close");
    check_windows(1);
    finish_test("hold_slot_reuse");
  endtask

  task automatic test_cancel_before();
    beat_t q[$];
    do_reset();
    publish(3, 2, 40, 0, 1);
    cancel(3, 2);
    for (int s = 0; s <= 1; s++) make_symbol(q, 3, 40, s, 10, 8);
    send(q, 0);
    drain();
    if (ev_count[3*8+2] != 0) fail("progress from a cancelled window");
    check_windows(2);
    finish_test("cancel_before");
  endtask

  // all four buffers taken, one window cancelled mid-input frees its buffer
  task automatic test_cancel_during();
    beat_t q[$], rest[$];
    do_reset();
    for (int c = 0; c < 4; c++) publish(c, 1, 50, 0, 1);
    publish(2, 3, 50, 2, 2);
    for (int c = 0; c < 4; c++) make_symbol(q, c, 50, 0, 10, 8);
    send(q, 0);
    drain();
    cancel(2, 1);
    make_symbol(rest, 2, 50, 1, 10, 8);
    make_symbol(rest, 2, 50, 2, 10, 8);
    watchdog_limit = 6;
    send(rest, 0);
    drain();
    if (!(ev_seen[2*8+3] && ev_bound[2*8+3])) fail("cancelled buffer was not freed");
    check_windows(3);
    finish_test("cancel_during");
  endtask

  task automatic test_cancel_after();
    beat_t q[$];
    do_reset();
    for (int c = 0; c < 4; c++) begin
      publish(c, 0, 60, 0, 0);
      make_symbol(q, c, 60, 0, 5, 8);
    end
    send(q, 0);
    drain();
    cancel(1, 0);
    m_used[1*8+0] = 0;
    publish(0, 1, 60, 2, 2);
    q.delete();
    make_symbol(q, 0, 60, 2, 5, 8);
    send(q, 0);
    drain();
    if (!(ev_seen[0*8+1] && ev_bound[0*8+1])) fail("buffer of a closed cancelled window not freed");
    check_windows(3);
    finish_test("cancel_after");
  endtask

  // every buffer closed and unreleased, so the next window waits for a release
  task automatic test_buffer_wait();
    beat_t q[$];
    do_reset();
    for (int c = 0; c < 4; c++) begin
      publish(c, 0, 70, 0, 0);
      make_symbol(q, c, 70, 0, 5, 8);
    end
    send(q, 0);
    drain();
    publish(3, 1, 70, 1, 1);
    q.delete();
    make_symbol(q, 3, 70, 1, 5, 8);
    watchdog_on = 0;
    fork
      send(q, 0);
      begin
        repeat (30) @(negedge clk);
        if (stall_max < 20) fail("beat did not wait for a buffer");
        release_buf(ev_buf[2*8+0]);
      end
    join
    drain();
    if (ev_buf[3*8+1] != ev_buf[2*8+0]) fail("released buffer not reused");
    m_used[2*8+0] = 0;
    check_windows(2);
    finish_test("buffer_wait");
  endtask

  // symbol 0 is read back while symbol 1 is being written
  task automatic test_read_during_write();
    beat_t q0[$], q1[$];
    int    bad;
    do_reset();
    publish(0, 4, 80, 0, 1);
    make_symbol(q0, 0, 80, 0, 120, 8);
    make_symbol(q1, 0, 80, 1, 200, 8);
    send(q0, 0);
    drain();
    if (ev_sym[4] != 0) fail("symbol 0 not reported");
    bad = 0;
    fork
      send(q1, 0);
      begin
        for (int row = 0; row < SYM_ROWS; row++) begin
          bit [107:0] data;
          bit written;
          read_row(ev_buf[4], row, data, written);
          if (written != m_rows.exists(4 * 1024 + row)) bad++;
          else if (written && data != m_rows[4*1024+row]) bad++;
        end
      end
    join
    if (bad != 0) fail($sformatf("%0d rows of symbol 0 read wrong during writes", bad));
    drain();
    check_windows(2);
    finish_test("read_during_write");
  endtask

  // four cells with aligned windows and interleaved symbol-0 beats at full rate
  task automatic test_four_cells_aligned();
    beat_t a[$], b[$], c[$], d[$], q[$];
    do_reset();
    watchdog_limit = 0;
    for (int cell_no = 0; cell_no < 4; cell_no++) publish(cell_no, 0, 90, 0, 1);
    for (int cell_no = 0; cell_no < 4; cell_no++) publish(cell_no, 1, 91, 0, 1);
    make_symbol(a, 0, 90, 0, 48, 8);
    make_symbol(b, 1, 90, 0, 48, 8);
    make_symbol(c, 2, 90, 0, 48, 8);
    make_symbol(d, 3, 90, 0, 48, 8);
    for (int i = 0; i < 400; i++) begin
      if (i < a.size()) q.push_back(a[i]);
      if (i < b.size()) q.push_back(b[i]);
      if (i < c.size()) q.push_back(c[i]);
      if (i < d.size()) q.push_back(d[i]);
    end
    for (int cell_no = 0; cell_no < 4; cell_no++) make_symbol(q, cell_no, 90, 1, 48, 8);
    send(q, 0);
    drain();
    check_windows(2);
    // next slot after the gather has released every buffer
    for (int cell_no = 0; cell_no < 4; cell_no++) release_buf(ev_buf[cell_no*8]);
    for (int cell_no = 0; cell_no < 4; cell_no++) m_used[cell_no*8] = 0;
    q.delete();
    for (int cell_no = 0; cell_no < 4; cell_no++) make_symbol(q, cell_no, 91, 0, 30, 8);
    send(q, 0);
    drain();
    check_windows(1);
    if (stall_max != 0) fail($sformatf("tready low for %0d cycles", stall_max));
    finish_test("four_cells_aligned");
  endtask

  // index of the first beat after which a REG is left half received
  function automatic int half_reg_beat(beat_t q[$]);
    foreach (q[i]) if (!q[i].last && (q[i].re + q[i].nre) % 9 != 0) return i;
    return -1;
  endfunction

  // cancelling the window that owns a half received REG drops the REG
  task automatic test_cancel_partial_own();
    beat_t q[$], head[$], rest[$];
    int    split;
    do_reset();
    publish(1, 4, 100, 0, 0);
    publish(1, 5, 100, 1, 1);
    make_symbol(q, 1, 100, 0, 12, 4);
    split = half_reg_beat(q);
    if (split < 0) fail("stimulus has no half received REG");
    head = q[0:split];
    rest = q[split+1:$];
    send(head, 0);
    drain();
    if (!p_valid[1]) fail("model holds no partial REG before the cancel");
    cancel(1, 4);
    if (p_valid[1]) fail("model kept the partial REG of the cancelled window");
    q.delete();
    make_symbol(q, 1, 100, 1, 12, 8);
    send({rest, q}, 0);
    drain();
    if (m_framing != 0) fail($sformatf("model expects %0d framing errors", m_framing));
    check_windows(1);
    finish_test("cancel_partial_own");
  endtask

  // cancelling another context of the cell leaves the half received REG alone
  task automatic test_cancel_partial_other();
    beat_t q[$], head[$], rest[$];
    int    split, split_prb;
    do_reset();
    publish(2, 1, 110, 0, 1);
    publish(2, 6, 111, 0, 0);
    make_symbol(q, 2, 110, 0, 12, 4);
    split = half_reg_beat(q);
    if (split < 0) fail("stimulus has no half received REG");
    head = q[0:split];
    rest = q[split+1:$];
    send(head, 0);
    drain();
    if (!p_valid[2]) fail("model holds no partial REG before the cancel");
    split_prb = p_prb[2];
    cancel(2, 6);
    if (!p_valid[2]) fail("model dropped the partial REG of another window");
    q.delete();
    make_symbol(q, 2, 110, 1, 12, 8);
    send({rest, q}, 0);
    drain();
    if (m_framing != 0) fail($sformatf("model expects %0d framing errors", m_framing));
    if (!m_rows.exists((2 * 8 + 1) * 1024 + split_prb))
      fail("model wrote no row for the REG split by the cancel");
    check_windows(2);
    finish_test("cancel_partial_other");
  endtask

  // a publish and a cancel taken in the same cycle
  task automatic publish_with_cancel(input int cell_no, input int ctx, input int slot, input int first,
                                     input int last, input int cancel_cell_no, input int cancel_ctx_no);
    bit met;
    met = 0;
    fork
      publish(cell_no, ctx, slot, first, last);
      cancel(cancel_cell_no, cancel_ctx_no);
      begin
        @(negedge clk);
        @(posedge clk);
        met = win_valid && win_ready && cancel_valid;
      end
    join
    if (!met) fail($sformatf("publish of %0d and cancel of %0d not in one cycle", cell_no * 8 + ctx,
                             cancel_cell_no * 8 + cancel_ctx_no));
  endtask

  // The cancelled window is the head, then it sits behind an open window, then
  // the publish is for another cell. Beats follow for every window.
  task automatic test_cancel_meets_publish();
    beat_t q[$];
    do_reset();
    publish(0, 1, 120, 0, 1);
    publish_with_cancel(0, 2, 120, 2, 2, 0, 1);
    for (int s = 0; s <= 2; s++) make_symbol(q, 0, 120, s, 8, 8);
    send(q, 0);
    drain();

    publish(1, 3, 121, 0, 0);
    publish(1, 4, 121, 1, 1);
    publish_with_cancel(1, 5, 121, 2, 2, 1, 4);
    publish_with_cancel(2, 0, 121, 0, 0, 1, 3);
    q.delete();
    for (int s = 0; s <= 2; s++) make_symbol(q, 1, 121, s, 8, 8);
    make_symbol(q, 2, 121, 0, 8, 8);
    send(q, 0);
    drain();
    check_windows(3);
    finish_test("cancel_meets_publish");
  endtask

  // one context published and cancelled slot after slot behind an open head
  task automatic test_cancel_queue_reuse();
    beat_t q[$];
    do_reset();
    watchdog_limit = 0;
    publish(0, 0, 120, 0, 0);
    for (int i = 0; i < 12; i++) begin
      publish(0, 1, 121 + i, 0, 1);
      cancel(0, 1);
    end
    publish(0, 2, 133, 0, 1);
    if (win_wait_max != 0) fail($sformatf("a publish waited %0d cycles", win_wait_max));
    make_symbol(q, 0, 120, 0, 20, 8);
    make_symbol(q, 0, 133, 0, 20, 8);
    make_symbol(q, 0, 133, 1, 20, 8);
    send(q, 0);
    drain();
    if (!(ev_seen[0*8+2] && ev_closed[0*8+2])) fail("window published after the cancels did not close");
    check_windows(2);
    finish_test("cancel_queue_reuse");
  endtask

  // the head cancelled before its input, windows behind it before and after theirs
  task automatic test_cancel_behind_head();
    beat_t a[$], b[$];
    do_reset();
    watchdog_limit = 0;
    publish(1, 0, 140, 0, 1);
    publish(1, 1, 140, 2, 2);
    publish(1, 2, 140, 3, 4);
    publish(1, 3, 140, 5, 5);
    cancel(1, 0);
    cancel(1, 1);
    for (int sym = 0; sym <= 4; sym++) make_symbol(a, 1, 140, sym, 15, 8);
    make_symbol(b, 1, 140, 5, 15, 8);
    fork
      send(a, 0);
      begin
        repeat (20) @(negedge clk);
        cancel(1, 3);
      end
    join
    send(b, 0);
    drain();
    if (!(ev_seen[1*8+2] && ev_closed[1*8+2])) fail("window behind the cancelled ones did not close");
    check_windows(2);

    // after its input: the buffer of the closed window is freed without a release
    cancel(1, 2);
    for (int cell_no = 0; cell_no < 4; cell_no++) publish(cell_no, 4, 141, 0, 0);
    a.delete();
    for (int cell_no = 0; cell_no < 4; cell_no++) make_symbol(a, cell_no, 141, 0, 10, 8);
    send(a, 0);
    drain();
    for (int cell_no = 0; cell_no < 4; cell_no++)
      if (!ev_bound[cell_no*8+4]) fail($sformatf("cell %0d found no free buffer", cell_no));
    check_windows(1);
    finish_test("cancel_behind_head");
  endtask

  // Two windows of one slot are cancelled in consecutive cycles, as two
  // commits give them, while the head takes beats at full rate.
  task automatic test_two_windows_cancelled();
    beat_t a[$], b[$];
    bit    streaming;
    do_reset();
    watchdog_limit = 0;
    publish(0, 2, 160, 0, 1);
    publish(0, 3, 160, 2, 2);
    publish(0, 4, 160, 3, 4);
    make_symbol(a, 0, 160, 0, 40, 8);
    for (int sym = 1; sym <= 4; sym++) make_symbol(b, 0, 160, sym, 20, 8);
    fork
      send({a, b}, 0);
      begin
        repeat (10) @(negedge clk);
        streaming = tvalid;
        cancel_valid = 1'b1;
        cancel_cell = 0;
        cancel_ctx = 2;
        @(negedge clk);
        streaming &= tvalid;
        no_more_ev[0*8+2] = 1;
        model_cancel(0, 2);
        cancel_ctx = 3;
        @(negedge clk);
        cancel_valid = 1'b0;
        no_more_ev[0*8+3] = 1;
        model_cancel(0, 3);
      end
    join
    drain();
    if (!streaming) fail("the cancels did not meet a stream of beats");
    if (ev_count[0*8+3] != 0) fail("progress from the cancelled window behind the head");
    if (!(ev_seen[0*8+4] && ev_closed[0*8+4])) fail("the third window did not close");
    check_windows(2);
    finish_test("two_windows_cancelled");
  endtask

  // A cancel meets the first beat of its window at the classify stage and a
  // publish of another window of the cell in the same cycle.
  task automatic test_cancel_meets_beat();
    beat_t q[$], rest[$], next[$];
    win_t  w;
    bit    met;
    do_reset();
    watchdog_limit = 0;
    publish(3, 4, 150, 0, 0);
    make_symbol(q, 3, 150, 0, 6, 8);
    make_symbol(next, 3, 150, 1, 10, 8);
    rest = q[1:$];

    // the beat enters the empty input queue one cycle ahead of the cancel
    @(negedge clk);
    tvalid = 1'b1;
    tdata = q[0].data;
    tuser = {q[0].nre, q[0].re, q[0].prb, q[0].sym, q[0].slot, q[0].cell_no};
    tlast = q[0].last;
    @(posedge clk);
    if (!tready) fail("the first beat was not taken at once");
    model_queue.push_back(q[0]);
    @(negedge clk);
    tvalid = 1'b0;
    cancel_valid = 1'b1;
    cancel_cell = 3;
    cancel_ctx = 4;
    win_valid = 1'b1;
    win_cell = 3;
    win_ctx = 5;
    win_slot = 150;
    win_first = 1;
    win_last = 1;
    #0.5;
    met = u_dut.binding && (u_dut.beat_cell == 3);
    if (!met) fail("the first beat did not reach the classify stage in the cycle of the cancel");
    if (!win_ready) fail("the publish in the cycle of the cancel was refused");
    @(negedge clk);
    cancel_valid = 1'b0;
    win_valid = 1'b0;
    no_more_ev[3*8+4] = 1;
    model_cancel(3, 4);
    w.ctx = 5;
    w.slot = 150;
    w.first = 1;
    w.last = 1;
    model_publish(3, w);
    no_more_ev[3*8+5] = 0;
    ev_seen[3*8+5] = 0;
    send({rest, next}, 0);
    drain();
    if (ev_count[3*8+4] != 0) fail("progress from the window cancelled at its first beat");
    if (!(ev_seen[3*8+5] && ev_closed[3*8+5])) fail("the window published with the cancel did not close");

    // the buffer bound by that beat is free again, so three more cells find one at once
    for (int cell_no = 0; cell_no < 3; cell_no++) publish(cell_no, 0, 151, 0, 0);
    q.delete();
    for (int cell_no = 0; cell_no < 3; cell_no++) make_symbol(q, cell_no, 151, 0, 10, 8);
    send(q, 0);
    drain();
    for (int cell_no = 0; cell_no < 3; cell_no++)
      if (!ev_bound[cell_no*8]) fail($sformatf("cell %0d found no free buffer", cell_no));
    check_windows(2);
    finish_test("cancel_meets_beat");
  endtask

  // Slots 80 and 81 each cancel their window of symbols 0 to 1 before any
  // input, and the window at symbol 6 stays. The late beats of both cancelled
  // windows come in stream order, slot 80 first.
  task automatic test_cancel_two_slots();
    beat_t q[$];
    do_reset();
    publish(0, 0, 80, 0, 1);
    publish(0, 1, 80, 6, 6);
    cancel(0, 0);
    publish(0, 2, 81, 0, 1);
    publish(0, 3, 81, 6, 6);
    cancel(0, 2);
    for (int slot = 80; slot <= 81; slot++) begin
      make_symbol(q, 0, slot, 0, 12, 8);
      make_symbol(q, 0, slot, 1, 12, 8);
      make_symbol(q, 0, slot, 6, 12, 8);
    end
    send(q, 0);
    drain();
    if (got_unplanned != 0) fail($sformatf("%0d beats of cancelled windows raised INPUT_UNPLANNED",
                                           got_unplanned));
    if (!(ev_seen[1] && ev_closed[1] && ev_seen[3] && ev_closed[3]))
      fail("a window at symbol 6 did not close");
    check_windows(1);
    finish_test("cancel_two_slots");
  endtask

  // Both slots have cancels on record and their windows at symbol 6 have
  // closed. A late beat of slot 91's cancelled window is still silent, and
  // one of its closed window is not.
  task automatic test_closed_after_cancels();
    beat_t q[$], late[$];
    do_reset();
    publish(1, 0, 90, 0, 1);
    publish(1, 1, 90, 6, 6);
    cancel(1, 0);
    publish(1, 2, 91, 0, 1);
    publish(1, 3, 91, 6, 6);
    cancel(1, 2);
    make_symbol(q, 1, 90, 6, 8, 8);
    make_symbol(q, 1, 91, 6, 8, 8);
    send(q, 0);
    drain();
    if (got_unplanned != 0) fail("a beat of an open window raised INPUT_UNPLANNED");
    make_symbol(late, 1, 91, 1, 4, 8);
    send(late, 0);
    drain();
    if (got_unplanned != 0) fail("a late beat of slot 91's cancelled window raised INPUT_UNPLANNED");
    late.delete();
    make_symbol(late, 1, 91, 6, 4, 8);
    send(late, 0);
    drain();
    if (got_unplanned != late.size())
      fail($sformatf("%0d late beats of the closed window raised %0d INPUT_UNPLANNED", late.size(),
                     got_unplanned));
    check_windows(1);
    finish_test("closed_after_cancels");
  endtask

  // Cancels in three slots keep the records of the last two, so late beats of
  // the first slot, which never retired, raise INPUT_UNPLANNED.
  task automatic test_cancel_third_slot();
    beat_t first[$], rest[$];
    do_reset();
    for (int slot = 100; slot <= 102; slot++) begin
      publish(2, slot - 100, slot, 0, 1);
      cancel(2, slot - 100);
    end
    make_symbol(first, 2, 100, 0, 4, 8);
    for (int slot = 101; slot <= 102; slot++) make_symbol(rest, 2, slot, 1, 4, 8);
    send({first, rest}, 0);
    drain();
    if (got_unplanned != first.size())
      fail($sformatf("%0d beats of the forgotten slot raised %0d INPUT_UNPLANNED", first.size(),
                     got_unplanned));
    check_windows(1);
    finish_test("cancel_third_slot");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_reg_assembly();
    test_short_beats();
    test_interleaved_cells();
    test_framing();
    test_early_close();
    test_unplanned();
    test_hold();
    test_hold_slot_reuse();
    test_cancel_before();
    test_cancel_during();
    test_cancel_after();
    test_buffer_wait();
    test_read_during_write();
    test_four_cells_aligned();
    test_cancel_partial_own();
    test_cancel_partial_other();
    test_cancel_meets_publish();
    test_cancel_queue_reuse();
    test_cancel_behind_head();
    test_two_windows_cancelled();
    test_cancel_meets_beat();
    test_cancel_two_slots();
    test_closed_after_cancels();
    test_cancel_third_slot();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "llrbuf unit tests failed");
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
