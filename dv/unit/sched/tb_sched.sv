// Unit testbench of kpd_sched with a behavioural reference model
`timescale 1ns / 1ps
`include "kpd_defs.vh"

module tb_sched;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        desc_wr_en = 1'b0;
  logic [`KPD_DESC_ADDR_W-1:0] desc_wr_addr = '0;
  logic [     `KPD_DESC_W-1:0] desc_wr_data = '0;
  logic                        snap_wr_en = 1'b0;
  logic [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr = '0;
  logic [                31:0] snap_wr_data = '0;
  logic                        commit_valid = 1'b0;
  wire                         commit_ready;
  logic [1:0]                  commit_cell = '0;
  logic [2:0]                  commit_ctx = '0;
  logic [6:0]                  commit_c = '0;
  logic [6:0]                  commit_s = '0;
  logic                        prog_valid = 1'b0;
  logic [1:0]                  prog_cell = '0;
  logic [2:0]                  prog_ctx = '0;
  logic                        prog_bound = 1'b0;
  logic [1:0]                  prog_buf = '0;
  logic [3:0]                  prog_sym = '0;
  logic                        prog_closed = 1'b0;
  wire                         cancel_valid;
  wire  [1:0]                  cancel_cell;
  wire  [2:0]                  cancel_ctx;
  wire                         job_valid;
  logic                        job_ready = 1'b0;
  wire  [63:0]                 job_desc;
  wire  [127:0]                job_geom;
  wire  [1:0]                  job_cell;
  wire  [2:0]                  job_ctx;
  wire                         job_buf_valid;
  wire  [1:0]                  job_buf;
  wire  [7:0]                  job_seq;
  wire                         job_last;
  logic                        crcq_full = 1'b0;
  logic                        verdict_valid = 1'b0;
  logic [1:0]                  verdict_cell = '0;
  logic [2:0]                  verdict_ctx = '0;
  wire                         release_valid;
  wire  [4:0]                  release_id;
  wire                         busy;

  always #1 clk = ~clk;

  kpd_sched u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_wr_en       (desc_wr_en),
      .desc_wr_addr     (desc_wr_addr),
      .desc_wr_data     (desc_wr_data),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_commit_valid   (commit_valid),
      .s_commit_ready   (commit_ready),
      .s_commit_cell    (commit_cell),
      .s_commit_ctx     (commit_ctx),
      .s_commit_c_count (commit_c),
      .s_commit_s_count (commit_s),
      .prog_valid       (prog_valid),
      .prog_cell        (prog_cell),
      .prog_ctx         (prog_ctx),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .cancel_valid     (cancel_valid),
      .cancel_cell      (cancel_cell),
      .cancel_ctx       (cancel_ctx),
      .m_job_valid      (job_valid),
      .m_job_ready      (job_ready),
      .m_job_desc       (job_desc),
      .m_job_geom       (job_geom),
      .m_job_cell       (job_cell),
      .m_job_ctx        (job_ctx),
      .m_job_buf_valid  (job_buf_valid),
      .m_job_buf        (job_buf),
      .m_job_seq        (job_seq),
      .m_job_last       (job_last),
      .crcq_full        (crcq_full),
      .verdict_valid    (verdict_valid),
      .verdict_cell     (verdict_cell),
      .verdict_ctx      (verdict_ctx),
      .ctx_release_valid(release_valid),
      .ctx_release_id   (release_id),
      .busy             (busy)
  );

  int    fails_in_test;
  int    passed = 0;
  int    failed = 0;
  string first_fail;

  function automatic void fail(input string why);
    if (fails_in_test == 0) first_fail = why;
    fails_in_test++;
  endfunction

  // ---------------------------------------------------------------------
  // reference model
  // ---------------------------------------------------------------------
  bit [63:0] m_desc      [32][64];
  bit [31:0] m_snap      [32][64];
  int        m_c         [32];
  int        m_s         [32];
  bit        m_committed [32];
  int        m_issued    [32];
  int        m_verdicts  [32];
  int        m_sym       [32];
  bit        m_closed    [32];
  bit        m_bound     [32];
  int        m_buf       [32];
  bit        m_released  [32];
  int        m_order     [$];
  int        m_seq;
  int        m_commits   [32];

  // a context is due for release once it has nothing left to decode
  function automatic bit release_due(int id);
    if (!m_committed[id]) return 0;
    if (m_c[id] + m_s[id] == 0) return 1;
    return m_closed[id] && m_verdicts[id] == m_c[id] + m_s[id];
  endfunction

  function automatic int next_entry(int id);
    if (m_issued[id] < m_c[id]) return m_issued[id];
    return 63 - (m_issued[id] - m_c[id]);
  endfunction

  function automatic bit next_ready(int id);
    int last;
    if (!m_committed[id] || m_issued[id] >= m_c[id] + m_s[id]) return 0;
    last = m_desc[id][next_entry(id)][9:6];
    return m_closed[id] || (m_sym[id] >= 0 && last <= m_sym[id]);
  endfunction

  function automatic bit [127:0] expected_geom(int id, int k);
    bit [127:0] g;
    bit [31:0] w0, w1, w2, w3;
    w0 = m_snap[id][20+4*k];
    w1 = m_snap[id][21+4*k];
    w2 = m_snap[id][22+4*k];
    w3 = m_snap[id][23+4*k];
    g = '0;
    g[44:0]    = {w1[12:0], w0};
    g[53:45]   = w1[24:16];
    g[55:54]   = w1[27:26];
    g[56]      = w1[28];
    g[58:57]   = w2[28:27];
    g[60:59]   = w2[30:29];
    g[69:61]   = w2[8:0];
    g[78:70]   = w2[17:9];
    g[87:79]   = w2[26:18];
    g[103:88]  = w3[15:0];
    g[119:104] = m_snap[id][1][15:0];
    g[123:120] = m_snap[id][2][3:0];
    return g;
  endfunction

  // expected jobs: always the oldest committed context with a ready descriptor
  typedef struct {
    int id;
    int entry;
  } job_t;
  job_t exp_jobs[$];

  function automatic void model_plan();
    forever begin
      int pick;
      pick = -1;
      foreach (m_order[i]) begin
        if (next_ready(m_order[i])) begin
          pick = m_order[i];
          break;
        end
      end
      if (pick < 0) break;
      exp_jobs.push_back('{pick, next_entry(pick)});
      m_issued[pick]++;
    end
  endfunction

  // ---------------------------------------------------------------------
  // job monitor and CRC queue
  // ---------------------------------------------------------------------
  int        crcq_count;
  int        crcq_pop_pct;
  int        ready_pct;
  int        got_jobs;
  typedef struct {
    int         id;
    bit [63:0]  desc;
    bit [127:0] geom;
    bit         buf_valid;
    bit [1:0]   buffer;
    bit [7:0]   seq;
    bit         last;
  } got_t;
  got_t      got_queue[$];
  int        issued_ids[$];
  int        releases   [32];
  int        cancels    [32];
  longint    commit_at  [32];
  longint    cancel_at  [32];
  longint    release_at [32];
  longint    cycle_now;
  int        due_wait   [32];
  bit        late       [32];

  // cycles from a context becoming due to its release pulse, with none other due
  localparam int RELEASE_LATENCY = 2;

  always @(posedge clk) begin
    cycle_now++;
    if (rst_n) begin
      if (job_valid && job_ready) begin
        got_jobs++;
        issued_ids.push_back(job_cell * 8 + job_ctx);
        got_queue.push_back('{job_cell * 8 + job_ctx, job_desc, job_geom, job_buf_valid, job_buf,
                              job_seq, job_last});
        crcq_count++;
      end
      if (crcq_count > 0 && $urandom_range(0, 99) < crcq_pop_pct) crcq_count--;
      for (int id = 0; id < 32; id++) begin
        if (release_due(id)) due_wait[id]++;
        else due_wait[id] = 0;
      end
      if (release_valid && release_due(release_id) && due_wait[release_id] < RELEASE_LATENCY)
        fail($sformatf("context %0d released %0d cycles after it became due", release_id,
                       due_wait[release_id]));
      for (int id = 0; id < 32; id++) begin
        int ahead;
        ahead = 0;
        for (int other = 0; other < 32; other++) if (other != id && release_due(other)) ahead++;
        if (!late[id] && due_wait[id] > RELEASE_LATENCY + ahead && !(release_valid && release_id == id)) begin
          late[id] = 1;
          fail($sformatf("context %0d due for %0d cycles and not released", id, due_wait[id]));
        end
      end
      if (release_valid) begin
        releases[release_id]++;
        release_at[release_id] = cycle_now;
        due_wait[release_id] = 0;
        if (!m_committed[release_id]) fail($sformatf("release of uncommitted context %0d", release_id));
        else if (m_c[release_id] + m_s[release_id] != 0 &&
                 !(m_closed[release_id] && m_verdicts[release_id] == m_c[release_id] + m_s[release_id]))
          fail($sformatf("early release of context %0d", release_id));
        m_committed[release_id] = 0;
      end
      if (commit_valid && commit_ready) commit_at[commit_cell*8+commit_ctx] = cycle_now;
      if (cancel_valid) begin
        cancels[cancel_cell*8+cancel_ctx]++;
        cancel_at[cancel_cell*8+cancel_ctx] = cycle_now;
      end
      if (job_valid && crcq_full && !$past(job_valid)) fail("job offered while the CRC queue is full");
    end
  end

  always @(negedge clk) begin
    crcq_full <= (crcq_count >= 16);
    job_ready <= ($urandom_range(0, 99) < ready_pct);
  end

  // cycle stamps of commits and jobs
  int unsigned cycle_count = 0;
  int unsigned commit_cycle;
  int unsigned job_cycle;

  always @(posedge clk) begin
    cycle_count++;
    if (commit_valid && commit_ready) commit_cycle = cycle_count;
    if (job_valid && job_ready) job_cycle = cycle_count;
  end

  // ---------------------------------------------------------------------
  // stimulus helpers
  // ---------------------------------------------------------------------
  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int id = 0; id < 32; id++) begin
      m_committed[id] = 0;
      m_issued[id] = 0;
      m_verdicts[id] = 0;
      m_sym[id] = -1;
      m_closed[id] = 0;
      m_bound[id] = 0;
      m_released[id] = 0;
      releases[id] = 0;
      cancels[id] = 0;
      m_commits[id] = 0;
      due_wait[id] = 0;
      late[id] = 0;
      m_c[id] = 0;
      m_s[id] = 0;
    end
    m_order.delete();
    exp_jobs.delete();
    issued_ids.delete();
    got_queue.delete();
    m_seq = 0;
    got_jobs = 0;
    crcq_count = 0;
    crcq_pop_pct = 100;
    ready_pct = 70;
    fails_in_test = 0;
  endtask

  // descriptor lists and snapshot of one context, written as the planner does
  task automatic write_ctx(input int id, input int c, input int s, input int max_sym);
    int entries[$];
    for (int i = 0; i < c; i++) entries.push_back(i);
    for (int i = 0; i < s; i++) entries.push_back(63 - i);
    foreach (entries[i]) begin
      bit [63:0] d;
      d = {$urandom, $urandom};
      d[63:53] = '0;
      d[1:0] = $urandom_range(0, 2);
      d[9:6] = $urandom_range(0, max_sym);
      m_desc[id][entries[i]] = d;
      @(negedge clk);
      desc_wr_en = 1'b1;
      desc_wr_addr = {id[4:0], 6'(entries[i])};
      desc_wr_data = d;
    end
    @(negedge clk);
    desc_wr_en = 1'b0;
    for (int w = 0; w < 64; w++) begin
      m_snap[id][w] = $urandom;
      @(negedge clk);
      snap_wr_en = 1'b1;
      snap_wr_addr = {id[4:0], 6'(w)};
      snap_wr_data = m_snap[id][w];
    end
    @(negedge clk);
    snap_wr_en = 1'b0;
  endtask

  task automatic commit(input int id, input int c, input int s);
    @(negedge clk);
    commit_valid = 1'b1;
    commit_cell = id / 8;
    commit_ctx = id % 8;
    commit_c = c;
    commit_s = s;
    @(posedge clk);
    while (!commit_ready) @(posedge clk);
    @(negedge clk);
    commit_valid = 1'b0;
    note_commit(id, c, s);
  endtask

  function automatic void note_commit(input int id, input int c, input int s);
    m_committed[id] = 1;
    m_c[id] = c;
    m_s[id] = s;
    m_issued[id] = 0;
    m_verdicts[id] = 0;
    m_commits[id]++;
    m_order.push_back(id);
  endfunction

  task automatic progress(input int id, input int buffer, input int sym, input bit closed);
    @(negedge clk);
    prog_valid = 1'b1;
    prog_cell = id / 8;
    prog_ctx = id % 8;
    prog_bound = (buffer >= 0);
    prog_buf = (buffer >= 0) ? buffer : 0;
    prog_sym = (sym >= 0) ? sym : 4'hf;
    prog_closed = closed;
    @(negedge clk);
    prog_valid = 1'b0;
    m_bound[id] = (buffer >= 0);
    m_buf[id] = buffer;
    m_sym[id] = sym;
    m_closed[id] = closed;
  endtask

  task automatic verdict(input int id);
    @(negedge clk);
    verdict_valid = 1'b1;
    verdict_cell = id / 8;
    verdict_ctx = id % 8;
    @(negedge clk);
    verdict_valid = 1'b0;
    m_verdicts[id]++;
  endtask

  // check one received job against the next planned one
  function automatic void check_job(got_t g);
    job_t e;
    int last_entry;
    if (exp_jobs.size() == 0) begin
      fail($sformatf("unexpected job from context %0d", g.id));
      return;
    end
    e = exp_jobs.pop_front();
    last_entry = (m_s[e.id] > 0) ? 64 - m_s[e.id] : m_c[e.id] - 1;
    if (g.id != e.id) fail($sformatf("job from context %0d, expected %0d", g.id, e.id));
    else if (g.desc != m_desc[e.id][e.entry])
      fail($sformatf("context %0d entry %0d descriptor differs", e.id, e.entry));
    else if (g.geom != expected_geom(e.id, m_desc[e.id][e.entry][1:0]))
      fail($sformatf("context %0d geometry differs", e.id));
    else if (g.seq != 8'(m_seq)) fail($sformatf("sequence %0d, expected %0d", g.seq, m_seq));
    else if (g.buf_valid != m_bound[e.id] || (m_bound[e.id] && g.buffer != m_buf[e.id]))
      fail($sformatf("context %0d buffer differs", e.id));
    else if (g.last != (e.entry == last_entry))
      fail($sformatf("context %0d last flag %0d wrong", e.id, g.last));
    m_seq++;
  endfunction

  // wait for the planned jobs, then make sure nothing else comes
  task automatic settle(input string phase);
    int wait_cycles;
    wait_cycles = 0;
    while (got_queue.size() < exp_jobs.size() && wait_cycles < 20000) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (60) @(negedge clk);
    if (got_queue.size() != exp_jobs.size())
      fail($sformatf("%s: %0d jobs, expected %0d", phase, got_queue.size(), exp_jobs.size()));
    while (got_queue.size() != 0) check_job(got_queue.pop_front());
    exp_jobs.delete();
  endtask

  // close every open window, return a verdict for every decode, then check
  // that each committed context was released exactly once
  task automatic release_all();
    int pending_ids[$];
    foreach (m_order[i]) begin
      int id;
      id = m_order[i];
      if (m_committed[id] && !m_closed[id]) progress(id, m_bound[id] ? m_buf[id] : -1, m_sym[id], 1'b1);
    end
    model_plan();
    settle("closing");
    foreach (m_order[i]) begin
      int id;
      id = m_order[i];
      for (int k = m_verdicts[id]; k < m_issued[id]; k++) pending_ids.push_back(id);
    end
    pending_ids.shuffle();
    foreach (pending_ids[i]) begin
      verdict(pending_ids[i]);
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    for (int id = 0; id < 32; id++) begin
      if (releases[id] != m_commits[id])
        fail($sformatf("context %0d released %0d times in %0d commits", id, releases[id], m_commits[id]));
      if (m_committed[id]) fail($sformatf("context %0d still committed at the end", id));
    end
    if (busy) fail("busy high after every verdict");
  endtask

  task automatic finish_test(input string name);
    release_all();
    if (fails_in_test == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_fail, fails_in_test);
      failed++;
    end
  endtask

  // one C-list descriptor on CORESET coreset, ready at symbol 0, and a fresh snapshot
  task automatic write_one(input int id, input int coreset);
    bit [63:0] d;
    d = {$urandom, $urandom};
    d[63:53] = '0;
    d[34] = 1'b0;
    d[9:6] = 4'd0;
    d[1:0] = 2'(coreset);
    m_desc[id][0] = d;
    @(negedge clk);
    desc_wr_en = 1'b1;
    desc_wr_addr = {id[4:0], 6'd0};
    desc_wr_data = d;
    for (int w = 0; w < 64; w++) begin
      m_snap[id][w] = $urandom;
      @(negedge clk);
      desc_wr_en = 1'b0;
      snap_wr_en = 1'b1;
      snap_wr_addr = {id[4:0], 6'(w)};
      snap_wr_data = m_snap[id][w];
    end
    @(negedge clk);
    snap_wr_en = 1'b0;
  endtask

  // Commits a one-decode context, writes one snapshot word offset cycles after
  // the commit is taken (none for offset 0) and returns the cycles to the job.
  task automatic job_with_write(input int id, input int offset, input int write_id, input int word,
                                output int latency);
    bit [31:0] data;
    data = $urandom;
    fork
      begin
        commit(id, 1, 0);
        progress(id, id % 4, 0, 1'b1);
      end
      if (offset > 0) begin
        do @(posedge clk); while (!(commit_valid && commit_ready));
        repeat (offset) @(negedge clk);
        snap_wr_en = 1'b1;
        snap_wr_addr = {write_id[4:0], 6'(word)};
        snap_wr_data = data;
        m_snap[write_id][word] = data;
        @(negedge clk);
        snap_wr_en = 1'b0;
      end
    join
    model_plan();
    settle($sformatf("write at +%0d to context %0d word %0d", offset, write_id, word));
    latency = int'(job_cycle) - int'(commit_cycle);
    verdict(id);
    repeat (4) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  task automatic test_issue_order();
    do_reset();
    write_ctx(0, 3, 2, 2);
    write_ctx(10, 4, 0, 2);
    write_ctx(3, 2, 3, 2);
    commit(0, 3, 2);
    commit(10, 4, 0);
    commit(3, 2, 3);
    repeat (20) @(negedge clk);
    if (got_jobs != 0) fail("jobs before any symbol completed");
    // the youngest context first, then older ones catch up
    progress(3, 1, 2, 1'b0);
    model_plan();
    settle("youngest");
    progress(0, 0, -1, 1'b1);
    progress(10, 2, 0, 1'b0);
    model_plan();
    settle("older");
    progress(10, 2, 2, 1'b1);
    model_plan();
    settle("rest");
    finish_test("issue_order");
  endtask

  task automatic test_ready_by_symbol();
    do_reset();
    write_ctx(17, 6, 4, 3);
    commit(17, 6, 4);
    for (int s = 0; s <= 3; s++) begin
      progress(17, 3, s, 1'b0);
      model_plan();
      settle($sformatf("symbol %0d", s));
    end
    progress(17, 3, 3, 1'b1);
    model_plan();
    settle("closed");
    if (m_issued[17] != 10) fail("not every decode issued");
    finish_test("ready_by_symbol");
  endtask

  task automatic test_verdict_release();
    int order[$];
    do_reset();
    write_ctx(5, 3, 1, 1);
    write_ctx(21, 2, 2, 1);
    commit(5, 3, 1);
    commit(21, 2, 2);
    progress(5, 1, 1, 1'b0);
    progress(21, -1, 1, 1'b0);
    model_plan();
    settle("issue");
    if (!busy) fail("busy low with decodes in flight");
    order = issued_ids;
    order.shuffle();
    foreach (order[i]) begin
      verdict(order[i]);
      repeat (3) @(negedge clk);
    end
    repeat (10) @(negedge clk);
    if (busy) fail("busy high after every verdict");
    if (releases[5] != 0 || releases[21] != 0) fail("released before the window closed");
    progress(21, -1, 1, 1'b1);
    repeat (10) @(negedge clk);
    if (releases[21] != 1) fail($sformatf("context 21 released %0d times", releases[21]));
    if (releases[5] != 0) fail("context 5 released while open");
    progress(5, 1, 1, 1'b1);
    repeat (10) @(negedge clk);
    if (releases[5] != 1) fail($sformatf("context 5 released %0d times", releases[5]));
    finish_test("verdict_release");
  endtask

  task automatic test_zero_cancel();
    do_reset();
    write_ctx(9, 2, 0, 0);
    commit(9, 2, 0);
    commit(30, 0, 0);
    repeat (10) @(negedge clk);
    if (cancels[30] != 1) fail($sformatf("context 30 cancelled %0d times", cancels[30]));
    if (releases[30] != 1) fail($sformatf("context 30 released %0d times", releases[30]));
    if (cancels[9] != 0 || releases[9] != 0) fail("context with decodes cancelled or released");
    progress(9, 0, 0, 1'b1);
    model_plan();
    settle("after cancel");
    finish_test("zero_cancel");
  endtask

  // Two windows of one slot of one cell commit with no decodes in consecutive
  // cycles. Each cancel comes one cycle after its commit and one cycle before
  // its release, which the LLR buffers rely on to empty the window entry first.
  task automatic test_two_zero_commits();
    do_reset();
    @(negedge clk);
    commit_valid = 1'b1;
    commit_cell = 2;
    commit_ctx = 3;
    commit_c = 0;
    commit_s = 0;
    @(negedge clk);
    note_commit(2 * 8 + 3, 0, 0);
    commit_ctx = 4;
    @(negedge clk);
    note_commit(2 * 8 + 4, 0, 0);
    commit_valid = 1'b0;
    repeat (8) @(negedge clk);
    for (int i = 0; i < 2; i++) begin
      int id;
      id = 2 * 8 + 3 + i;
      if (cancels[id] != 1 || releases[id] != 1)
        fail($sformatf("context %0d cancelled %0d and released %0d times", id, cancels[id], releases[id]));
      else if (cancel_at[id] != commit_at[id] + 1)
        fail($sformatf("context %0d cancelled %0d cycles after its commit", id, cancel_at[id] - commit_at[id]));
      else if (release_at[id] <= cancel_at[id])
        fail($sformatf("context %0d released %0d cycles after its cancel", id, release_at[id] - cancel_at[id]));
    end
    settle("after two cancels");
    finish_test("two_zero_commits");
  endtask

  // a slow CRC queue fills up and the scheduler must wait
  task automatic test_crcq_backpressure();
    do_reset();
    crcq_pop_pct = 2;
    ready_pct = 100;
    write_ctx(1, 20, 10, 0);
    write_ctx(12, 8, 0, 0);
    commit(1, 20, 10);
    commit(12, 8, 0);
    progress(1, 2, 0, 1'b1);
    progress(12, 1, 0, 1'b1);
    model_plan();
    settle("full queue");
    if (m_seq != 38) fail($sformatf("%0d decodes issued", m_seq));
    finish_test("crcq_backpressure");
  endtask

  // descriptor writes for other contexts keep the RAM port busy
  task automatic test_write_priority();
    do_reset();
    write_ctx(2, 5, 5, 2);
    commit(2, 5, 5);
    progress(2, 0, 2, 1'b1);
    model_plan();
    fork
      settle("with writes");
      for (int i = 0; i < 3; i++) write_ctx(8 + i, 10, 10, 2);
    join
    finish_test("write_priority");
  endtask

  // many contexts, random counts and progress order
  task automatic test_random_mix();
    int ids[$];
    do_reset();
    ready_pct = 50;
    crcq_pop_pct = 20;
    for (int i = 0; i < 12; i++) begin
      int id;
      id = $urandom_range(0, 31);
      if (id inside {ids}) continue;
      ids.push_back(id);
    end
    foreach (ids[i]) begin
      int c, s;
      c = $urandom_range(0, 12);
      s = $urandom_range(0, 6);
      if (c + s == 0) c = 1;
      write_ctx(ids[i], c, s, 5);
      commit(ids[i], c, s);
    end
    for (int sym = 0; sym <= 5; sym++) begin
      foreach (m_order[i]) progress(m_order[i], i % 4, sym, sym == 5);
      model_plan();
      settle($sformatf("symbol %0d", sym));
    end
    finish_test("random_mix");
  endtask

  // A snapshot write on each cycle from the commit to the job. Writes to the words
  // that the job reads, in another context, and to words of its own context that
  // it does not read, must leave the job's geometry as its own snapshot gives it.
  // A write that meets a read delays the job, which shows the read was hit.
  task automatic test_snapshot_write_during_read();
    int base;
    int latency;
    int other;
    int met[$];
    string delays;
    int read_words[6];
    int unread_words[3];
    do_reset();
    ready_pct = 100;
    other = 13;
    write_one(other, 0);

    // baseline, no write
    write_one(2, 1);
    job_with_write(2, 0, 0, 0, base);
    if (base <= 0) fail($sformatf("job %0d cycles after its commit", base));

    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = 1; offset <= base + 2; offset++) begin
        for (int slot = 0; slot < (pass == 0 ? 6 : 3); slot++) begin
          int id;
          int coreset;
          id = (offset + slot) % 8;
          coreset = (offset + slot) % 3;
          read_words = '{1, 2, 20 + 4 * coreset, 21 + 4 * coreset, 22 + 4 * coreset, 23 + 4 * coreset};
          unread_words = '{0, 3, 20 + 4 * ((coreset + 1) % 3)};
          write_one(id, coreset);
          if (pass == 0) job_with_write(id, offset, other, read_words[slot], latency);
          else job_with_write(id, offset, id, unread_words[slot], latency);
          if (latency != base && !(offset inside {met})) begin
            met.push_back(offset);
            delays = {delays, $sformatf(" +%0d (%0d)", offset, latency - base)};
          end
          if (latency < base) fail($sformatf("job %0d cycles after its commit, %0d without a write", latency, base));
        end
      end
    end
    $display("  snapshot_write_during_read: job %0d cycles after its commit, delayed by a write at%s",
             base, delays);
    if (met.size() == 0) fail("no snapshot write delayed a job, so no write met a read");

    // the other context holds every word written to it
    for (int k = 0; k < 3; k++) begin
      m_desc[other][k] = {$urandom, $urandom};
      m_desc[other][k][63:53] = '0;
      m_desc[other][k][34] = 1'b0;
      m_desc[other][k][9:6] = 4'd0;
      m_desc[other][k][1:0] = 2'(k);
      @(negedge clk);
      desc_wr_en = 1'b1;
      desc_wr_addr = {5'(other), 6'(k)};
      desc_wr_data = m_desc[other][k];
    end
    @(negedge clk);
    desc_wr_en = 1'b0;
    commit(other, 3, 0);
    progress(other, 1, 0, 1'b1);
    model_plan();
    settle("context written during the sweep");
    finish_test("snapshot_write_during_read");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_issue_order();
    test_ready_by_symbol();
    test_verdict_release();
    test_zero_cancel();
    test_two_zero_commits();
    test_crcq_backpressure();
    test_write_priority();
    test_random_mix();
    test_snapshot_write_during_read();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sched unit tests failed");
    $finish;
  end

  initial begin
    #10000000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
